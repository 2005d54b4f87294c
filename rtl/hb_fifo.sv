// Flop-based synchronous FIFO with valid/ready on both sides.
module hb_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count_q
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic push_s0;
  logic pop_s0;

  assign in_ready  = (count_q != CNT_W'(DEPTH));
  assign out_valid = (count_q != '0);
  assign out_data  = mem_q[rd_ptr_q];
  assign push_s0   = in_valid & in_ready;
  assign pop_s0    = out_valid & out_ready;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_s0) wr_ptr_q <= ptr_next(wr_ptr_q);
      if (pop_s0) rd_ptr_q <= ptr_next(rd_ptr_q);
      if (push_s0 != pop_s0) count_q <= push_s0 ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // STORAGE
  // Payload flops carry no reset because valid is tracked by the count.
  always_ff @(posedge clk) begin
    if (push_s0) mem_q[wr_ptr_q] <= in_data;
  end

endmodule
