// APB4 master. Every access is a setup cycle, an access cycle held until
// PREADY, and one idle cycle.
class hb_tb_apb_agent;
  virtual hb_tb_apb_if vif;
  virtual hb_tb_sys_if sys;
  semaphore            bus;  // one access at a time when two threads use the port

  function new(virtual hb_tb_apb_if vif, virtual hb_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    bus = new(1);
  endfunction

  function void drive_idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endfunction

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    bus.get(1);
    @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 0;
    @(negedge vif.clk);
    vif.penable = 1;
    do @(posedge vif.clk); while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    drive_idle();
    bus.put(1);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access (1, addr, data, 4'hF, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access (0, addr, 0, 4'h0, data, slverr);
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) tb_fail($sformatf("APB write to %03h answered PSLVERR", addr));
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) tb_fail($sformatf("APB read of %03h answered PSLVERR", addr));
  endtask
endclass
