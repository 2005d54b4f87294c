// Line request queue: lines join in turn and leave through a registered output.
module hb_lb_queue
  import hb_pkg::*;
#(
    parameter int unsigned PAYLOAD_W   = 8,
    parameter int unsigned NUM_CLASSES = 1
) (
    input logic clk,
    input logic rst_n,

    // JOIN
    input  logic [NUM_CLASSES-1:0][NUM_LINES-1:0] want_s0,
    output logic [  NUM_LINES-1:0]                push_s0,

    // CLASS ORDER
    input logic [NUM_CLASSES-1:0] first_s0,  // classes served ahead of the others

    // HEAD
    output logic [LINE_IDX_W-1:0] head_line_s0,
    input  logic                  head_live_s0,    // low drops a stale entry
    input  logic                  head_hold_s0,    // high keeps the entry for a cycle
    input  logic [ PAYLOAD_W-1:0] head_payload_s0,

    // REGISTERED REQUEST
    output logic                 out_valid_q,
    input  logic                 out_ready_s0,
    input  logic                 out_cancel_s0,     // withdraw a request not taken this cycle
    output logic [PAYLOAD_W-1:0] out_payload_q,
    output logic [NUM_LINES-1:0] out_line_onehot_q  // the request's line as one bit per line
);

  localparam int unsigned COUNT_W = LINE_IDX_W + 1;

  // LINE RINGS
  // A line joins only while it has no live entry, but the stale entry of a
  // freed or stolen line stays until it reaches the head, and the same line
  // can join again behind it. A full ring therefore holds off new joins
  // instead of wrapping the pointers.
  logic [NUM_CLASSES-1:0][ NUM_LINES-1:0] class_push_s0;
  logic [NUM_CLASSES-1:0]                 head_valid_s0;
  logic [NUM_CLASSES-1:0][LINE_IDX_W-1:0] class_head_s0;
  logic [NUM_CLASSES-1:0]                 pop_s0;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ring
    logic                                  join_valid_s0;
    logic [LINE_IDX_W-1:0]                 join_line_s0;
    logic [ NUM_LINES-1:0][LINE_IDX_W-1:0] ring_q;
    logic [LINE_IDX_W-1:0]                 wr_ptr_q;
    logic [LINE_IDX_W-1:0]                 rd_ptr_q;
    logic [   COUNT_W-1:0]                 count_q;
    logic                                  push_any_s0;

    // JOIN PICK
    always_comb begin
      join_valid_s0 = 1'b0;
      join_line_s0  = '0;
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if (want_s0[c][l] && !join_valid_s0) begin
          join_valid_s0 = 1'b1;
          join_line_s0  = LINE_IDX_W'(l);
        end
      end
    end

    assign push_any_s0 = join_valid_s0 && (count_q != COUNT_W'(NUM_LINES));
    assign head_valid_s0[c] = (count_q != '0);
    assign class_head_s0[c] = ring_q[rd_ptr_q];

    always_comb begin
      class_push_s0[c] = '0;
      class_push_s0[c][join_line_s0] = push_any_s0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push_any_s0) wr_ptr_q <= wr_ptr_q + 1'b1;
        if (pop_s0[c]) rd_ptr_q <= rd_ptr_q + 1'b1;
        if (push_any_s0 != pop_s0[c]) count_q <= push_any_s0 ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    // Ring contents carry no reset because the count marks what is valid.
    always_ff @(posedge clk) begin
      if (push_any_s0) ring_q[wr_ptr_q] <= join_line_s0;
    end
  end

  always_comb begin
    push_s0 = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      push_s0 |= class_push_s0[c];
    end
  end

  // CLASS PICK
  // A class in first_s0 goes ahead. Otherwise the classes after the one
  // loaded last go first, so that no class waits behind a busy one.
  logic [NUM_CLASSES-1:0] last_q;
  logic [NUM_CLASSES-1:0] after_last_s0;
  logic [NUM_CLASSES-1:0] pick_s0;
  logic                   pick_valid_s0;
  logic                   load_s0;

  always_comb begin
    after_last_s0 = '0;
    for (int unsigned c = 1; c < NUM_CLASSES; c++) begin
      after_last_s0[c] = after_last_s0[c-1] || last_q[c-1];
    end
  end

  always_comb begin
    pick_s0 = '0;
    pick_valid_s0 = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (head_valid_s0[c] && first_s0[c] && !pick_valid_s0) begin
        pick_s0[c] = 1'b1;
        pick_valid_s0 = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (head_valid_s0[c] && after_last_s0[c] && !pick_valid_s0) begin
        pick_s0[c] = 1'b1;
        pick_valid_s0 = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (head_valid_s0[c] && !pick_valid_s0) begin
        pick_s0[c] = 1'b1;
        pick_valid_s0 = 1'b1;
      end
    end
  end

  always_comb begin
    head_line_s0 = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (pick_s0[c]) head_line_s0 |= class_head_s0[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (load_s0) begin
      last_q <= pick_s0;
    end
  end

  // HEAD TO OUTPUT
  assign load_s0 = pick_valid_s0 && head_live_s0 && !head_hold_s0
      && (!out_valid_q || out_ready_s0 || out_cancel_s0);
  assign pop_s0 = (load_s0 || (pick_valid_s0 && !head_live_s0)) ? pick_s0 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load_s0 || out_ready_s0 || out_cancel_s0) begin
      out_valid_q <= load_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_payload_q     <= '0;
      out_line_onehot_q <= '0;
    end else if (load_s0) begin
      out_payload_q     <= head_payload_s0;
      out_line_onehot_q <= NUM_LINES'(1) << head_line_s0;
    end
  end

endmodule
