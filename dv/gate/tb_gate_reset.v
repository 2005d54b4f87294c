`timescale 1ns / 1ps

// The layout build sets the AXI ID width on the command line, as for the RTL
`ifndef HB_AXI_ID_W
`define HB_AXI_ID_W 4
`endif

module tb_gate_reset;

  localparam integer ResetCycles = 8;
  localparam integer CheckCycles = 64;
  localparam integer QuietCycles = 1;  // sampled release cycles with valid and ready still low
  localparam integer IdBits = 2 * `HB_AXI_ID_W;

  reg clk;
  reg rst_n;

  // DEVICE PORT INPUTS
  reg [1:0] dev_awvalid;
  reg [IdBits-1:0] dev_awid;
  reg [63:0] dev_awaddr;
  reg [15:0] dev_awlen;
  reg [5:0] dev_awsize;
  reg [3:0] dev_awburst;
  reg [1:0] dev_awlock;
  reg [7:0] dev_awcache;
  reg [5:0] dev_awprot;
  reg [1:0] dev_wvalid;
  reg [127:0] dev_wdata;
  reg [15:0] dev_wstrb;
  reg [1:0] dev_wlast;
  reg [1:0] dev_bready;
  reg [1:0] dev_arvalid;
  reg [IdBits-1:0] dev_arid;
  reg [63:0] dev_araddr;
  reg [15:0] dev_arlen;
  reg [5:0] dev_arsize;
  reg [3:0] dev_arburst;
  reg [1:0] dev_arlock;
  reg [7:0] dev_arcache;
  reg [5:0] dev_arprot;
  reg [1:0] dev_rready;

  // ACE PORT INPUTS
  reg ace_arready;
  reg ace_rvalid;
  reg [5:0] ace_rid;
  reg [127:0] ace_rdata;
  reg [3:0] ace_rresp;
  reg ace_rlast;
  reg ace_awready;
  reg ace_wready;
  reg ace_bvalid;
  reg [5:0] ace_bid;
  reg [1:0] ace_bresp;
  reg ace_acvalid;
  reg [31:0] ace_acaddr;
  reg [3:0] ace_acsnoop;
  reg [2:0] ace_acprot;
  reg ace_crready;
  reg ace_cdready;

  // APB INPUTS
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;

  // CONTROL OUTPUTS
  wire [1:0] dev_awready;
  wire [1:0] dev_wready;
  wire [1:0] dev_bvalid;
  wire [1:0] dev_arready;
  wire [1:0] dev_rvalid;
  wire [1:0] dev_rlast;
  wire ace_arvalid;
  wire ace_rready;
  wire ace_rack;
  wire ace_awvalid;
  wire ace_wvalid;
  wire ace_wlast;
  wire ace_bready;
  wire ace_wack;
  wire ace_acready;
  wire ace_crvalid;
  wire ace_cdvalid;
  wire ace_cdlast;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  // DATA OUTPUTS
  wire [IdBits-1:0] dev_bid;
  wire [3:0] dev_bresp;
  wire [IdBits-1:0] dev_rid;
  wire [127:0] dev_rdata;
  wire [3:0] dev_rresp;
  wire [5:0] ace_arid;
  wire [31:0] ace_araddr;
  wire [7:0] ace_arlen;
  wire [2:0] ace_arsize;
  wire [1:0] ace_arburst;
  wire ace_arlock;
  wire [3:0] ace_arcache;
  wire [2:0] ace_arprot;
  wire [3:0] ace_arsnoop;
  wire [1:0] ace_ardomain;
  wire [1:0] ace_arbar;
  wire [5:0] ace_awid;
  wire [31:0] ace_awaddr;
  wire [7:0] ace_awlen;
  wire [2:0] ace_awsize;
  wire [1:0] ace_awburst;
  wire ace_awlock;
  wire [3:0] ace_awcache;
  wire [2:0] ace_awprot;
  wire [2:0] ace_awsnoop;
  wire [1:0] ace_awdomain;
  wire [1:0] ace_awbar;
  wire [127:0] ace_wdata;
  wire [15:0] ace_wstrb;
  wire [4:0] ace_crresp;
  wire [127:0] ace_cddata;
  wire [31:0] apb_prdata;

  hb_iocb u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dev_awvalid (dev_awvalid),
      .dev_awready (dev_awready),
      .dev_awid    (dev_awid),
      .dev_awaddr  (dev_awaddr),
      .dev_awlen   (dev_awlen),
      .dev_awsize  (dev_awsize),
      .dev_awburst (dev_awburst),
      .dev_awlock  (dev_awlock),
      .dev_awcache (dev_awcache),
      .dev_awprot  (dev_awprot),
      .dev_wvalid  (dev_wvalid),
      .dev_wready  (dev_wready),
      .dev_wdata   (dev_wdata),
      .dev_wstrb   (dev_wstrb),
      .dev_wlast   (dev_wlast),
      .dev_bvalid  (dev_bvalid),
      .dev_bready  (dev_bready),
      .dev_bid     (dev_bid),
      .dev_bresp   (dev_bresp),
      .dev_arvalid (dev_arvalid),
      .dev_arready (dev_arready),
      .dev_arid    (dev_arid),
      .dev_araddr  (dev_araddr),
      .dev_arlen   (dev_arlen),
      .dev_arsize  (dev_arsize),
      .dev_arburst (dev_arburst),
      .dev_arlock  (dev_arlock),
      .dev_arcache (dev_arcache),
      .dev_arprot  (dev_arprot),
      .dev_rvalid  (dev_rvalid),
      .dev_rready  (dev_rready),
      .dev_rid     (dev_rid),
      .dev_rdata   (dev_rdata),
      .dev_rresp   (dev_rresp),
      .dev_rlast   (dev_rlast),
      .ace_arvalid (ace_arvalid),
      .ace_arready (ace_arready),
      .ace_arid    (ace_arid),
      .ace_araddr  (ace_araddr),
      .ace_arlen   (ace_arlen),
      .ace_arsize  (ace_arsize),
      .ace_arburst (ace_arburst),
      .ace_arlock  (ace_arlock),
      .ace_arcache (ace_arcache),
      .ace_arprot  (ace_arprot),
      .ace_arsnoop (ace_arsnoop),
      .ace_ardomain(ace_ardomain),
      .ace_arbar   (ace_arbar),
      .ace_rvalid  (ace_rvalid),
      .ace_rready  (ace_rready),
      .ace_rid     (ace_rid),
      .ace_rdata   (ace_rdata),
      .ace_rresp   (ace_rresp),
      .ace_rlast   (ace_rlast),
      .ace_rack    (ace_rack),
      .ace_awvalid (ace_awvalid),
      .ace_awready (ace_awready),
      .ace_awid    (ace_awid),
      .ace_awaddr  (ace_awaddr),
      .ace_awlen   (ace_awlen),
      .ace_awsize  (ace_awsize),
      .ace_awburst (ace_awburst),
      .ace_awlock  (ace_awlock),
      .ace_awcache (ace_awcache),
      .ace_awprot  (ace_awprot),
      .ace_awsnoop (ace_awsnoop),
      .ace_awdomain(ace_awdomain),
      .ace_awbar   (ace_awbar),
      .ace_wvalid  (ace_wvalid),
      .ace_wready  (ace_wready),
      .ace_wdata   (ace_wdata),
      .ace_wstrb   (ace_wstrb),
      .ace_wlast   (ace_wlast),
      .ace_bvalid  (ace_bvalid),
      .ace_bready  (ace_bready),
      .ace_bid     (ace_bid),
      .ace_bresp   (ace_bresp),
      .ace_wack    (ace_wack),
      .ace_acvalid (ace_acvalid),
      .ace_acready (ace_acready),
      .ace_acaddr  (ace_acaddr),
      .ace_acsnoop (ace_acsnoop),
      .ace_acprot  (ace_acprot),
      .ace_crvalid (ace_crvalid),
      .ace_crready (ace_crready),
      .ace_crresp  (ace_crresp),
      .ace_cdvalid (ace_cdvalid),
      .ace_cdready (ace_cdready),
      .ace_cddata  (ace_cddata),
      .ace_cdlast  (ace_cdlast),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .irq         (irq)
  );

  always #6.25 clk = !clk;

  // PEER INPUTS
  // Peers keep every valid low while the bridge is in reset, as AXI and ACE
  // require. Payload and ready inputs stay X through reset and only turn
  // known, with every ready high, in the cycle reset is released.
  task automatic drive_payload(input value);
    begin
      dev_awid = {IdBits{value}};
      dev_awaddr = {64{value}};
      dev_awlen = {16{value}};
      dev_awsize = {6{value}};
      dev_awburst = {4{value}};
      dev_awlock = {2{value}};
      dev_awcache = {8{value}};
      dev_awprot = {6{value}};
      dev_wdata = {128{value}};
      dev_wstrb = {16{value}};
      dev_wlast = {2{value}};
      dev_arid = {IdBits{value}};
      dev_araddr = {64{value}};
      dev_arlen = {16{value}};
      dev_arsize = {6{value}};
      dev_arburst = {4{value}};
      dev_arlock = {2{value}};
      dev_arcache = {8{value}};
      dev_arprot = {6{value}};
      ace_rid = {6{value}};
      ace_rdata = {128{value}};
      ace_rresp = {4{value}};
      ace_rlast = value;
      ace_bid = {6{value}};
      ace_bresp = {2{value}};
      ace_acaddr = {32{value}};
      ace_acsnoop = {4{value}};
      ace_acprot = {3{value}};
      apb_pwrite = value;
      apb_paddr = {12{value}};
      apb_pwdata = {32{value}};
      apb_pstrb = {4{value}};
      apb_pprot = {3{value}};
    end
  endtask

  task automatic drive_ready(input value);
    begin
      dev_bready = {2{value}};
      dev_rready = {2{value}};
      ace_arready = value;
      ace_awready = value;
      ace_wready = value;
      ace_crready = value;
      ace_cdready = value;
    end
  endtask

  // CHECK
  integer cycle;
  integer unknown_count;
  integer checked_cycles;
  integer active_count;
  integer quiet_cycles;

`define HB_CHECK_KNOWN(signal) \
  if (^signal === 1'bx) begin \
    unknown_count = unknown_count + 1; \
    $display("FAIL %0s cycle %0d: %0s is %b", phase, cycle, `"signal`", signal); \
  end

  task automatic check_known(input [8*16-1:0] phase);
    begin
      checked_cycles = checked_cycles + 1;
      `HB_CHECK_KNOWN(dev_awready)
      `HB_CHECK_KNOWN(dev_wready)
      `HB_CHECK_KNOWN(dev_bvalid)
      `HB_CHECK_KNOWN(dev_arready)
      `HB_CHECK_KNOWN(dev_rvalid)
      `HB_CHECK_KNOWN(dev_rlast)
      `HB_CHECK_KNOWN(ace_arvalid)
      `HB_CHECK_KNOWN(ace_rready)
      `HB_CHECK_KNOWN(ace_rack)
      `HB_CHECK_KNOWN(ace_awvalid)
      `HB_CHECK_KNOWN(ace_wvalid)
      `HB_CHECK_KNOWN(ace_wlast)
      `HB_CHECK_KNOWN(ace_bready)
      `HB_CHECK_KNOWN(ace_wack)
      `HB_CHECK_KNOWN(ace_acready)
      `HB_CHECK_KNOWN(ace_crvalid)
      `HB_CHECK_KNOWN(ace_cdvalid)
      `HB_CHECK_KNOWN(ace_cdlast)
      `HB_CHECK_KNOWN(apb_pready)
      `HB_CHECK_KNOWN(apb_pslverr)
      `HB_CHECK_KNOWN(irq)
    end
  endtask

  // Valid and ready outputs low in reset and in the release cycles
`define HB_CHECK_LOW(signal) \
  if ((|signal) !== 1'b0) begin \
    active_count = active_count + 1; \
    $display("FAIL %0s cycle %0d: %0s is %b, expected low", phase, cycle, `"signal`", signal); \
  end

  task automatic check_quiet(input [8*16-1:0] phase);
    begin
      quiet_cycles = quiet_cycles + 1;
      `HB_CHECK_LOW(dev_awready)
      `HB_CHECK_LOW(dev_wready)
      `HB_CHECK_LOW(dev_bvalid)
      `HB_CHECK_LOW(dev_arready)
      `HB_CHECK_LOW(dev_rvalid)
      `HB_CHECK_LOW(ace_arvalid)
      `HB_CHECK_LOW(ace_rready)
      `HB_CHECK_LOW(ace_awvalid)
      `HB_CHECK_LOW(ace_wvalid)
      `HB_CHECK_LOW(ace_bready)
      `HB_CHECK_LOW(ace_acready)
      `HB_CHECK_LOW(ace_crvalid)
      `HB_CHECK_LOW(ace_cdvalid)
      `HB_CHECK_LOW(apb_pready)
    end
  endtask

  initial begin
    clk = 1'b0;
    unknown_count = 0;
    checked_cycles = 0;
    active_count = 0;
    quiet_cycles = 0;

    // Everything starts X, reset included, for one cycle
    rst_n = 1'bx;
    {dev_awvalid, dev_wvalid, dev_arvalid} = 6'bx;
    {ace_rvalid, ace_bvalid, ace_acvalid, apb_psel, apb_penable} = 5'bx;
    drive_payload(1'bx);
    drive_ready(1'bx);
    @(negedge clk);

    // RESET
    // The first check comes before the next rising edge, so only the
    // asynchronous assertion can have cleared the outputs.
    rst_n = 1'b0;
    {dev_awvalid, dev_wvalid, dev_arvalid} = 6'b0;
    {ace_rvalid, ace_bvalid, ace_acvalid, apb_psel, apb_penable} = 5'b0;
    cycle = -1;
    #1;
    check_known("in reset");
    check_quiet("in reset");
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("in reset");
      check_quiet("in reset");
    end

    // RELEASE
    rst_n = 1'b1;
    drive_payload(1'b0);
    drive_ready(1'b1);
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
      if (cycle < QuietCycles) check_quiet("after reset");
    end

    if (unknown_count == 0 && active_count == 0 && checked_cycles == ResetCycles + CheckCycles + 1 &&
        quiet_cycles == ResetCycles + QuietCycles + 1) begin
      $display("gate reset: PASS, every control output known at %0d samples in and after reset, valid and ready low at %0d",
               checked_cycles, quiet_cycles);
    end else begin
      $display("gate reset: FAIL, %0d unknown and %0d active control outputs at %0d samples",
               unknown_count, active_count, checked_cycles);
    end
    $finish;
  end

endmodule
