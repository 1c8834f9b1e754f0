// -----------------------------------------------------------------------------------------------
// axl_bw_model -- cycle model of the bandwidth regulation unit (unit testbench).
// Function : the regulation unit of the specification (Bandwidth regulation chapter), written
//            from its text: the window counter (the first window begins in the first cycle
//            after reset; the cycle after a restart pulse is the first cycle of a window; else
//            the counter wraps from LEN-1 to 0), the charges of one cycle summed per
//            partition over the banks (stat_o.charged two cycles later), the line count of the
//            window (two cycles after the charge; set to the charges of the window's first
//            cycle at each window start; saturating at 0xFFFF), and the registered decisions
//            (a cycle after the count): over = MAX != 0xFFFF and LINES >= MAX (MAX 0 acts as
//            1), hold = over and HARD, demote = over and not HARD, boost = LINES < MIN and not
//            over, quota = QUOTA with 0 sent as 1; win_start three cycles after a window's
//            first cycle; partitions at or above the configured count all 0 with the reset
//            quota (the MSHRs per bank).
// Latency  : step() is one clock edge; the expected outputs are those of the cycle after it.
// Handshake: none (called by the testbench once a cycle, after it has driven the inputs).
// -----------------------------------------------------------------------------------------------
class axl_bw_model;
  localparam int MaxParts = 8;
  localparam int MaxBanks = 4;
  localparam int LinesMax = 65535;  // 16-bit count, saturating; MAX 0xFFFF is unlimited

  int num_parts;
  int num_banks;
  int num_mshr;

  // Inputs of the current cycle (set by the testbench before step())
  int win_len;
  bit restart;
  int max_lines[MaxParts];
  int min_lines[MaxParts];
  bit hard[MaxParts];
  int quota[MaxParts];
  bit chg_rd[MaxBanks];
  int chg_rd_part[MaxBanks];
  bit chg_wb[MaxBanks];
  int chg_wb_part[MaxBanks];

  // State, as visible in the current cycle
  int cnt;  // window counter (0: first cycle of a window)
  int chg_sum[MaxParts];  // sum of the previous cycle's charges (internal register)
  int charged[MaxParts];  // stat_o.charged: the sum of the charges two cycles ago
  bit first_d1;  // the previous cycle was a window's first cycle
  bit first_d2;
  int lines[MaxParts];  // LINES, two cycles behind the charges
  bit hold[MaxParts];
  bit demote[MaxParts];
  bit boost[MaxParts];
  int quota_o[MaxParts];
  bit win_start;

  // Coverage of the rules
  int unsigned n_win_start;
  int unsigned n_restart;
  int unsigned n_multi;  // cycles where one partition was charged by two or more lines
  int unsigned n_sat;  // cycles with a saturated count
  int unsigned n_hold;
  int unsigned n_demote;
  int unsigned n_boost;
  int unsigned n_max0;
  int unsigned n_edge;  // LINES == MAX at a decision
  int unsigned n_min_edge;  // LINES == MIN at a decision
  int unsigned n_quota0;

  function new(int parts, int banks, int mshr);
    num_parts = parts;
    num_banks = banks;
    num_mshr = mshr;
    reset();
  endfunction

  function void reset();
    cnt = 0;
    first_d1 = 1'b0;
    first_d2 = 1'b0;
    win_start = 1'b0;
    restart = 1'b0;
    win_len = 4096;
    for (int p = 0; p < MaxParts; p++) begin
      chg_sum[p] = 0;
      charged[p] = 0;
      lines[p] = 0;
      hold[p] = 1'b0;
      demote[p] = 1'b0;
      boost[p] = 1'b0;
      quota_o[p] = num_mshr;
      max_lines[p] = LinesMax;
      min_lines[p] = 0;
      hard[p] = 1'b0;
      quota[p] = num_mshr;
    end
    for (int b = 0; b < MaxBanks; b++) begin
      chg_rd[b] = 1'b0;
      chg_wb[b] = 1'b0;
      chg_rd_part[b] = 0;
      chg_wb_part[b] = 0;
    end
  endfunction

  // One clock edge: the inputs and state of the current cycle give the state of the next
  function void step();
    int  sum[MaxParts];
    int  n_cnt;
    bit  first_now;
    int  n_lines[MaxParts];
    bit  over;
    int  lim;
    foreach (sum[p]) sum[p] = 0;
    for (int b = 0; b < num_banks; b++) begin
      if (chg_rd[b]) sum[chg_rd_part[b]]++;
      if (chg_wb[b]) sum[chg_wb_part[b]]++;
    end
    foreach (sum[p]) if (sum[p] > 1) n_multi++;
    first_now = (cnt == 0);
    // window counter of the next cycle
    if (restart) begin
      n_cnt = 0;  // the cycle after the pulse is the first of a window
      n_restart++;
    end else begin
      n_cnt = (cnt >= win_len - 1) ? 0 : cnt + 1;
    end
    // line count of the next cycle: from the charges of the previous cycle (chg_sum)
    for (int p = 0; p < MaxParts; p++) begin
      if (first_d1) n_lines[p] = chg_sum[p];
      else n_lines[p] = lines[p] + chg_sum[p];
      if (n_lines[p] > LinesMax) n_lines[p] = LinesMax;
    end
    // decisions of the next cycle from the count and configuration of this cycle
    for (int p = 0; p < MaxParts; p++) begin
      if (p >= num_parts) begin
        hold[p] = 1'b0;
        demote[p] = 1'b0;
        boost[p] = 1'b0;
        quota_o[p] = num_mshr;
        continue;
      end
      lim = (max_lines[p] == 0) ? 1 : max_lines[p];  // MAX 0 acts as 1
      over = (max_lines[p] != LinesMax) && (lines[p] >= lim);
      hold[p] = over && hard[p];
      demote[p] = over && !hard[p];
      boost[p] = (lines[p] < min_lines[p]) && !over;
      quota_o[p] = (quota[p] == 0) ? 1 : quota[p];
      if (hold[p]) n_hold++;
      if (demote[p]) n_demote++;
      if (boost[p]) n_boost++;
      if (max_lines[p] == 0) n_max0++;
      if (lines[p] == max_lines[p] && max_lines[p] != LinesMax) n_edge++;
      if (lines[p] == min_lines[p] && min_lines[p] != 0) n_min_edge++;
      if (quota[p] == 0) n_quota0++;
      if (lines[p] == LinesMax) n_sat++;
    end
    win_start = first_d2;
    if (first_d2) n_win_start++;
    first_d2 = first_d1;
    first_d1 = first_now;
    foreach (lines[p]) lines[p] = n_lines[p];
    foreach (charged[p]) charged[p] = chg_sum[p];
    foreach (chg_sum[p]) chg_sum[p] = sum[p];
    cnt = n_cnt;
  endfunction
endclass
