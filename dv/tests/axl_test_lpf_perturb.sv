// -----------------------------------------------------------------------------------------------
// axl_test_lpf_perturb -- replay of a recorded sequence that has changed: 5% of its addresses
// removed and 5% new ones inserted at random places (List prefetcher chapter: Replay, the
// window tolerates inserted and missing addresses; Hit for the figures, Gateway target at least
// 60%).
// Function : lpf_replay with the perturbed second pass: removed entries are skipped by the
//            window (no two removals adjacent), inserted lines are new misses that match
//            nothing. Same figure rules and checks as lpf_replay.
// Latency  : DRAM model latency 100 cycles.
// Handshake: as lpf_replay.
// -----------------------------------------------------------------------------------------------
class axl_test_lpf_perturb extends axl_test_lpf_replay;
  function new(axl_env e);
    super.new(e, "lpf_perturb");
    pct_del = 5;
    pct_ins = 5;
    target = 0.60;
  endfunction
endclass
