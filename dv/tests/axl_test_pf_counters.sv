// -----------------------------------------------------------------------------------------------
// axl_test_pf_counters -- prefetch event counters against ascending demand streams.
// Function : the counters are cleared, then every port reads one ascending stream of 48
//            never-touched lines within one 4 KiB page (default AxUSER hint, so streams are
//            found through the recent-miss filter), a line every 40 cycles, DRAM latency 100.
//            By the Registers chapter (PF_*_COUNT) and the Prefetcher chapter (detection): the
//            streams must be detected and prefetched (PF_ISSUED_COUNT above 0) and some demand
//            reads must hit prefetched lines (PF_USEFUL_COUNT above 0); PF_USEFUL_COUNT counts
//            first demand hits on prefetched lines, so it never exceeds PF_ISSUED_COUNT, and
//            PF_LATE_COUNT never exceeds the demand reads sent. Data by the scoreboards.
// Latency  : a line every 40 cycles per port; DRAM model latency 100 cycles.
// Handshake: APB reads of the counters after the traffic drains.
// -----------------------------------------------------------------------------------------------
class axl_test_pf_counters extends axl_test_base;
  localparam int unsigned N_LINES = 48;
  localparam int unsigned PERIOD = 40;
  localparam bit [11:0] R_PF_ISSUED = 12'h14C;
  localparam bit [11:0] R_PF_USEFUL = 12'h150;
  localparam bit [11:0] R_PF_LATE = 12'h154;

  function new(axl_env e);
    super.new("pf_counters", e);
    max_cycles = 200000;
  endfunction

  virtual task body();
    bit [31:0] issued;
    bit [31:0] useful;
    bit [31:0] late;
    int        n_done;
    set_dram(100, 1'b0, 100);
    reg_write(R_PF_ISSUED, 32'h0);
    reg_write(R_PF_USEFUL, 32'h0);
    reg_write(R_PF_LATE, 32'h0);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          // one page per port, far from every other test region
          stream_reads(pp, pp, 0, 40'h20_0000_0000 + 40'(pp) * 40'h10_0000, N_LINES, PERIOD, 5'd0);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
    env.wait_idle();
    reg_read(R_PF_ISSUED, issued);
    reg_read(R_PF_USEFUL, useful);
    reg_read(R_PF_LATE, late);
    $display("pf_counters: %0d streams of %0d lines: PF_ISSUED %0d, PF_USEFUL %0d, PF_LATE %0d",
             NP, N_LINES, issued, useful, late);
    check(issued > 0, "no prefetch issued for ascending demand miss streams");
    check(useful > 0, "no demand read hit a prefetched line");
    check(useful <= issued, $sformatf("PF_USEFUL %0d above PF_ISSUED %0d", useful, issued));
    check(late <= NP * N_LINES, $sformatf(
          "PF_LATE %0d above the %0d demand reads", late, NP * N_LINES));
  endtask
endclass
