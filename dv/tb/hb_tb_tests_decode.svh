// DECODE CHECK ORDER ON A DISABLED PORT
// Both ports are disabled after reset. The port check comes first in the
// decode order, so a request that is also malformed is logged with the
// disabled-port code. Every case is run before the test fails, so the log
// lists each wrong code.
class hb_tb_err_disabled_order_test extends hb_tb_test;
  string wrong_codes;

  function new(hb_tb_env env);
    super.new(env);
    wrong_codes = "";
  endfunction

  task check_code(string what, int port, bit [3:0] id, bit [31:0] addr);
    bit [31:0] info;
    bit [31:0] value;
    env.cycles(4);
    env.apb.read_ok(REG_ERR_INFO, info);
    if (!info[0]) tb_fail($sformatf("%s: no error logged", what));
    if (info[8] != 1'(port) || info[15:12] != id)
      tb_fail($sformatf(
              "%s: ERR_INFO port %0d id %0h, expected port %0d id %0h",
              what,
              info[8],
              info[15:12],
              port,
              id
              ));
    env.apb.read_ok(REG_ERR_ADDR, value);
    if (value != addr) tb_fail($sformatf("%s: ERR_ADDR %08h, expected %08h", what, value, addr));
    if (info[7:4] != 4'(ERR_PORT_DISABLED))
      wrong_codes = {
        wrong_codes,
        $sformatf(" %s logged code %0d, expected %0d;", what, info[7:4], ERR_PORT_DISABLED)
      };
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
  endtask

  task write_case(string what, int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                  bit [1:0] burst);
    env.send(port, env.make_burst(port, fold_id(id), addr, len, 3, burst));
    env.wait_responses();
    check_code(what, port, fold_id(id), addr);
  endtask

  task read_case(string what, int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                 bit [2:0] size, bit [1:0] burst);
    hb_tb_read read = env.make_read(port, fold_id(id), addr, len, size, burst);
    env.send_read(port, read);
    env.wait_read(read, 2000);
    foreach (read.resp[beat]) begin
      if (read.resp[beat] != RESP_SLVERR)
        tb_fail($sformatf("%s: RRESP %0d on beat %0d, expected SLVERR", what, read.resp[beat], beat
                ));
    end
    check_code(what, port, fold_id(id), addr);
  endtask

  virtual task body();
    env.watchdog_limit = 50_000;
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);

    // WELL-FORMED REQUESTS
    write_case("INCR write on port 0", 0, 4'h1, 32'h1000_0000, 3, BURST_INCR);
    read_case("INCR read on port 1", 1, 4'h2, 32'h2000_0000, 3, 3, BURST_INCR);

    // MALFORMED REQUESTS
    write_case("FIXED write on port 0", 0, 4'h3, 32'h1000_0040, 3, BURST_FIXED);
    write_case("WRAP write of 5 beats on port 1", 1, 4'h4, 32'h2000_0040, 4, BURST_WRAP);
    write_case("reserved burst write on port 0", 0, 4'h5, 32'h1000_0080, 1, BURST_RESERVED);
    read_case("FIXED read on port 0", 0, 4'h6, 32'h1000_0000, 3, 3, BURST_FIXED);
    read_case("16-byte beat read on port 1", 1, 4'h7, 32'h2000_0000, 1, 4, BURST_INCR);
    if (wrong_codes != "") tb_fail({"decode check order:", wrong_codes});

    env.setup();
    env.send(0, env.make_burst(0, fold_id(4'h8), 32'h1000_0000, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, fold_id(4'h9), 32'h2000_0000, 7, 3, BURST_INCR));
    finish_clean();
  endtask
endclass

function automatic hb_tb_test create_decode_order_test(string name, hb_tb_env env);
  case (name)
    "err_disabled_order": begin
      hb_tb_err_disabled_order_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
