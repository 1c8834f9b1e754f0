#!/usr/bin/env bash
# Draw of the mutant lines (run once; its output is dv/mutants/drawn.txt, committed with this
# script). Candidates: every line of the units' RTL (rtl/, without the package constants of
# rtl/pkg and the behavioral models of the ASAP7 macros) that holds an assignment, a condition
# or a selection, without comments, declarations, port connections, loop headers, generate
# conditions and lint sinks; shuffled once with a recorded seed.
set -euo pipefail
seed=${1:-20261219}
find rtl -name '*.sv' -not -path 'rtl/pkg/*' -not -path 'rtl/common/asap7/*' | sort \
  | xargs grep -nE '(<=|[^=!<>]=[^=]|\bif \(|\?)' \
  | grep -vE '^[^:]+:[0-9]+:\s*(//|`|localparam|parameter|input|output|logic|typedef|\.|for )' \
  | grep -vE 'begin : g_|unused' \
  | shuf --random-source=<(yes "$seed")
