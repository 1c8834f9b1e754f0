// -----------------------------------------------------------------------------------------------
// axl_apb_agent -- APB4 requester for the register port of the cache (own clock domain).
// Function : write() and read() run one transfer each (setup phase, then access phase until
//            PREADY) and return PSLVERR; concurrent callers are served one at a time. PSTRB is
//            driven low on reads. A transfer that sees no PREADY within timeout_cycles ends with
//            slverr set and an error report; one that meets presetn low at a rising edge of pclk
//            (setup or access phase) is cut: PSEL and PENABLE fall and it ends with slverr set
//            and cut_by_reset, without a report (the requester restarts with its reset).
// Timing   : samples at the rising edge of pclk and drives axl_dv_skew after it; an idle cycle
//            separates two transfers. A transfer starts no earlier than the second rising edge
//            of pclk after presetn rises (PSEL low until then: Integration chapter, Resets).
// Handshakes: APB4 psel / penable / pready.
// -----------------------------------------------------------------------------------------------
class axl_apb_agent;
  virtual axl_apb_if vif;
  semaphore          bus_lock;
  int                timeout_cycles = 2000;
  bit [2:0]          prot = 3'd0;
  int unsigned       n_writes;
  int unsigned       n_reads;
  int unsigned       n_errors;   // timeouts and transfers cut by reset
  bit                cut_by_reset;  // the last transfer met presetn low and was cut

  function new(virtual axl_apb_if vif);
    this.vif = vif;
    bus_lock = new(1);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    n_writes = 0;
    n_reads = 0;
    n_errors = 0;
  endfunction

  task xfer(bit wr, bit [11:0] a, bit [31:0] wd, bit [3:0] strb, output bit [31:0] rd,
            output bit slverr);
    int n;
    bus_lock.get();
    rd = '0;
    slverr = 1'b0;
    cut_by_reset = 1'b0;
    while (vif.presetn !== 1'b1 || vif.rst_edges < 2) @(posedge vif.pclk);
    @(posedge vif.pclk);
    axl_dv_skew();
    // setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= wr;
    vif.paddr <= a;
    vif.pwdata <= wr ? wd : 32'd0;
    vif.pstrb <= wr ? strb : 4'd0;
    vif.pprot <= prot;
    @(posedge vif.pclk);
    axl_dv_skew();
    // access phase, unless a reset has come
    if (vif.presetn !== 1'b1) cut_by_reset = 1'b1;
    else vif.penable <= 1'b1;
    n = 0;
    while (!cut_by_reset) begin
      @(posedge vif.pclk);
      if (vif.presetn !== 1'b1) begin
        cut_by_reset = 1'b1;
        break;
      end
      if (vif.pready === 1'b1) begin
        rd = vif.prdata;
        slverr = (vif.pslverr === 1'b1);
        break;
      end
      n++;
      if (n >= timeout_cycles) begin
        n_errors++;
        slverr = 1'b1;
        $error("APB agent: no PREADY within %0d cycles at address %h", timeout_cycles, a);
        break;
      end
    end
    if (cut_by_reset) begin
      n_errors++;
      slverr = 1'b1;
    end
    axl_dv_skew();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    if (wr) n_writes++;
    else n_reads++;
    bus_lock.put();
  endtask

  task write(bit [11:0] a, bit [31:0] d, bit [3:0] strb, output bit slverr);
    bit [31:0] unused;
    xfer(1'b1, a, d, strb, unused, slverr);
  endtask

  task read(bit [11:0] a, output bit [31:0] d, output bit slverr);
    xfer(1'b0, a, 32'd0, 4'd0, d, slverr);
  endtask
endclass
