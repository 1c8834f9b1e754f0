// -----------------------------------------------------------------------------------------------
// axl_test_cov_rd_unaligned -- read bursts whose first beat is unaligned, narrow and full width.
// Function : per port, in its own address range: for every transfer size up to the port width
//            and every byte offset of the first beat inside its transfer, INCR reads whose
//            first beat starts at that offset, placed so that the beats after it cross the
//            half line and the line boundary (the beat after an unaligned first beat is at the
//            next size-aligned address: AXI4, "Unaligned transfers"). Each case is read twice:
//            from never-touched lines (refills, the beats come as the halves land) and again
//            resident (hits). Then the same cases with three IDs at once (two reads of one ID,
//            one of another, so that R order within an ID and the interleave across IDs are
//            both used) and RREADY back-pressure. The lines are written first with random data
//            through the port (full strobes), so every byte lane the reads return is known to
//            the reference model.
// Latency  : DRAM model latency 30 cycles.
// Handshake: checks by the scoreboards: every R beat's valid byte lanes (address and lanes of
//            each beat from the reference model's beat rules), RRESP, beat count and RLAST
//            against the reference model; R order within an ID.
// -----------------------------------------------------------------------------------------------
class axl_test_cov_rd_unaligned extends axl_test_base;
  localparam int unsigned CASE_BYTES = 256;  // address room of one case (four lines)
  localparam int unsigned BACK_RREADY = 40;  // RREADY high percentage of the back-pressured pass

  function new(axl_env e);
    super.new("cov_rd_unaligned", e);
    max_cycles = 400000;
  endfunction

  // Start address of case k of size s with first-beat byte offset u: the first beat sits in
  // the last transfer of a half line or of a line, so that the next beats cross it.
  function bit [39:0] case_addr(bit [39:0] base, int k, int s, int u, bit at_line_end);
    int unsigned nb;
    bit [39:0]   slot;
    nb = 1 << s;
    slot = base + 40'(k) * 40'(CASE_BYTES);
    // the last transfer of the first half line (or of the first line), plus the offset
    return slot + 40'((at_line_end ? AXL_LINE_BYTES : AXL_LINE_BYTES / 2) - nb) + 40'(u);
  endfunction

  // Beats that take the burst from its first transfer into the next line and beyond its half
  function int case_len(int s);
    int unsigned nb;
    nb = 1 << s;
    // one transfer in the first line, a whole line after it, and one more beat
    return (AXL_LINE_BYTES / nb) + 1;
  endfunction

  task write_room(int p, bit [39:0] base, int n_cases);
    axl_axi_txn t;
    for (int i = 0; i < n_cases * int'(CASE_BYTES) / AXL_LINE_BYTES; i++) begin
      t = mk_line(1'b1, p, 4, base + 40'(i) * AXL_LINE_BYTES);
      env.send(t);
    end
    env.wait_port_idle(p);
  endtask

  // Every (size, offset, position) case once, one read at a time
  task pass_serial(int p, bit [39:0] base, output int n_cases);
    int        k;
    bit [39:0] a;
    k = 0;
    for (int s = 0; s <= int'(max_size); s++) begin
      for (int u = 0; u < (1 << s); u++) begin
        for (int e = 0; e < 2; e++) begin
          a = case_addr(base, k, s, u, e != 0);
          env.send(mk(1'b0, p, 1, a, case_len(s), s, AXL_BURST_INCR));
          env.wait_port_idle(p);
          k++;
        end
      end
    end
    n_cases = k;
  endtask

  // The same cases three at a time: IDs 1, 2, 1
  task pass_overlap(int p, bit [39:0] base);
    int        k;
    int        n_open;
    int        id;
    bit [39:0] a;
    k = 0;
    n_open = 0;
    for (int s = 0; s <= int'(max_size); s++) begin
      for (int u = 0; u < (1 << s); u++) begin
        for (int e = 0; e < 2; e++) begin
          a  = case_addr(base, k, s, u, e != 0);
          id = (n_open == 1) ? 2 : 1;
          env.send(mk(1'b0, p, id, a, case_len(s), s, AXL_BURST_INCR));
          k++;
          n_open++;
          if (n_open == 3) begin
            env.wait_port_idle(p);
            n_open = 0;
          end
        end
      end
    end
    env.wait_port_idle(p);
  endtask

  task port_seq(int p);
    bit [39:0] cold;
    bit [39:0] warm;
    int        n_cases;
    cold = 40'h00_0300_0000 + 40'(p) * 40'h0010_0000;
    warm = cold + 40'h0008_0000;
    // never-touched lines: refills (DRAM content, known to the model), then resident
    pass_serial(p, cold, n_cases);
    pass_serial(p, cold, n_cases);
    // written lines: hits on dirty data, with and without R back-pressure
    write_room(p, warm, n_cases);
    pass_serial(p, warm, n_cases);
    pass_overlap(p, warm);
    env.agt[p].rready_pct = BACK_RREADY;
    pass_overlap(p, warm);
    pass_overlap(p, cold);
    env.agt[p].rready_pct = 100;
    $display("cov_rd_unaligned: port %0d ran %0d cases a pass", p, n_cases);
  endtask

  virtual task body();
    int n_done;
    set_dram(30, 1'b0, 100);
    n_done = 0;
    for (int p = 0; p < int'(NP); p++) begin
      automatic int pp = p;
      fork
        begin
          port_seq(pp);
          n_done++;
        end
      join_none
    end
    wait (n_done == int'(NP));
  endtask
endclass
