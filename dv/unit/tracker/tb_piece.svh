// One placed write piece as the reference model sees it.
class tb_piece;
  int unsigned seq;  // placement order over both ports
  int unsigned burst;  // burst serial over both ports, from the stimulus
  int unsigned trk;
  bit [PORT_IDX_W-1:0] port;
  bit [AXI_ID_W-1:0] id;
  bit strict;
  bit coherent;
  bit [LINE_IDX_W-1:0] line;
  bit [LINE_OFS_W-1:0] byte_lo;
  bit [LINE_OFS_W-1:0] byte_hi;
  bit last;
  bit [BQ_IDX_W-1:0] bq;
  bit data_done;
  bit burst_err;
  bit poisoned;  // drop decided, as the ordering rule propagates it per cycle
  bit doomed;  // ordered behind a failed write by transitive closure
  bit rack_pending;

  // Ordering rule: same port, and either piece strict or both of one ID. The pieces of one
  // non-coherent burst do not wait for each other, while coherent pieces keep their order.
  function bit orders_behind(tb_piece older);
    if (older.port != port || older.seq >= seq) return 0;
    if (!(older.strict || strict || older.id == id)) return 0;
    return coherent || older.burst != burst;
  endfunction
endclass
