// Allocation stage: line lookup and placement of one device piece per cycle.
module hb_lb_alloc
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PIECES FROM INGRESS
    input  logic   [NUM_PORTS-1:0] ing_lb_piece_valid_q,
    input  piece_t [NUM_PORTS-1:0] ing_lb_piece_q,
    output logic   [NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    output place_t                 lb_ing_place_s0,

    // TRACKER ENTRY
    input  logic                       trk_lb_free_valid_q,
    input  logic       [TRK_IDX_W-1:0] trk_lb_free_idx_q,
    output logic                       lb_trk_alloc_valid_s0,
    output trk_alloc_t                 lb_trk_alloc_s0,

    // LINE STATE
    input line_state_vec_t line_all_state_q,
    input line_tag_vec_t line_all_tag_q,
    input line_mask_vec_t line_all_span_q,
    input logic [NUM_LINES-1:0] evict_alloc_full_s0,  // owned, written in full, no live piece
    input logic [NUM_LINES-1:0] line_all_rd_close_q,

    // READS WAITING ON AN ADDRESS
    input rd_line_t [NUM_PORTS-1:0] rdp_lb_wait_q,

    // PLACEMENT
    output logic         alloc_line_place_valid_s0,
    output place_event_t alloc_line_place_s0,

    // LINES IN THE WAY OF A NON-COHERENT PIECE
    output logic [NUM_LINES-1:0] alloc_evict_close_s0,

    // LINES A WAITING COHERENT PIECE WILL MERGE INTO
    output logic [NUM_LINES-1:0] alloc_evict_hold_s0
);

  // PER-LINE CLASSES
  // A full owned line takes a piece only while a waiting piece holds back its
  // WriteBack. The hold is applied here, so that the path from the address
  // match to the merge decision stays in this unit.
  logic [NUM_LINES-1:0] held_s0;
  logic [NUM_LINES-1:0] open_s0;
  logic [NUM_LINES-1:0] full_open_s0;
  logic [NUM_LINES-1:0] mergeable_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      held_s0[l] = (line_all_state_q[l] != LINE_FREE);
      open_s0[l] = !line_all_rd_close_q[l] && ((line_all_state_q[l] == LINE_DECIDE)
          || (line_all_state_q[l] == LINE_WAIT_DATA) || (line_all_state_q[l] == LINE_REQUEST)
          || (line_all_state_q[l] == LINE_REQUESTED) || (line_all_state_q[l] == LINE_LOST)
          || ((line_all_state_q[l] == LINE_OWNED) && !evict_alloc_full_s0[l]));
      full_open_s0[l] = !line_all_rd_close_q[l] && evict_alloc_full_s0[l];
    end
  end

  // FREE LINE
  logic                  free_any_s0;
  logic [LINE_IDX_W-1:0] free_line_s0;

  always_comb begin
    free_any_s0  = 1'b0;
    free_line_s0 = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (!held_s0[l] && !free_any_s0) begin
        free_any_s0  = 1'b1;
        free_line_s0 = LINE_IDX_W'(l);
      end
    end
  end

  // LOOKUP PER PORT
  logic [NUM_PORTS-1:0][LINE_BYTES-1:0] span_s0;
  logic [NUM_PORTS-1:0][ NUM_LINES-1:0] coh_hit_s0;
  logic [NUM_PORTS-1:0][ NUM_LINES-1:0] nc_hit_s0;
  logic [NUM_PORTS-1:0][ NUM_LINES-1:0] merge_hit_s0;
  logic [NUM_PORTS-1:0][LINE_IDX_W-1:0] merge_line_s0;
  logic [NUM_PORTS-1:0]                 merge_s0;
  logic [NUM_PORTS-1:0]                 new_line_s0;
  logic [NUM_PORTS-1:0]                 placeable_s0;
  logic [NUM_PORTS-1:0]                 read_wait_s0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      span_s0[p] = span_mask(ing_lb_piece_q[p].byte_lo, ing_lb_piece_q[p].byte_hi);

      // A line that a read waits for is not taken again until the read issues.
      read_wait_s0[p] = 1'b0;
      for (int unsigned r = 0; r < NUM_PORTS; r++) begin
        if (rdp_lb_wait_q[r].valid && (rdp_lb_wait_q[r].line_addr == ing_lb_piece_q[p].line_addr))
        begin
          read_wait_s0[p] = 1'b1;
        end
      end

      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        logic addr_match;
        addr_match = held_s0[l] && (line_all_tag_q[l].line_addr == ing_lb_piece_q[p].line_addr);
        coh_hit_s0[p][l] = addr_match && line_all_tag_q[l].coherent;
        nc_hit_s0[p][l] = addr_match && !line_all_tag_q[l].coherent;
      end
    end
  end

  // DECISION PER PORT
  // The hits feed the eviction hold-back and so mergeable_s0. The decision
  // sits in a block of its own to keep the two apart in simulation.
  always_comb begin
    mergeable_s0 = open_s0 | (full_open_s0 & alloc_evict_hold_s0);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        merge_hit_s0[p][l] = coh_hit_s0[p][l] && mergeable_s0[l]
            && ((line_all_span_q[l] & span_s0[p]) == '0);
      end

      // At most one coherent line holds an address, so an OR encode is enough.
      merge_line_s0[p] = '0;
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if (merge_hit_s0[p][l]) merge_line_s0[p] |= LINE_IDX_W'(l);
      end

      if (ing_lb_piece_q[p].coherent) begin
        merge_s0[p]    = (nc_hit_s0[p] == '0) && (merge_hit_s0[p] != '0);
        new_line_s0[p] = (nc_hit_s0[p] == '0) && (coh_hit_s0[p] == '0) && !read_wait_s0[p];
      end else begin
        merge_s0[p]    = 1'b0;
        new_line_s0[p] = (coh_hit_s0[p] == '0) && !read_wait_s0[p];
      end

      placeable_s0[p] = ing_lb_piece_valid_q[p] && trk_lb_free_valid_q
          && (merge_s0[p] || (new_line_s0[p] && free_any_s0));
    end
  end

  // A non-coherent piece can only wait for a coherent line to be released,
  // so the line is asked to close even with idle eviction off.
  always_comb begin
    alloc_evict_close_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ing_lb_piece_valid_q[p] && !ing_lb_piece_q[p].coherent) begin
        alloc_evict_close_s0 |= coh_hit_s0[p];
      end
    end
  end

  // A coherent piece that hits a coherent line merges once the line's
  // uncommitted bytes are gone, so that line holds back its WriteBack and
  // its drain close. A non-coherent piece waits for the release instead and
  // holds nothing.
  always_comb begin
    alloc_evict_hold_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ing_lb_piece_valid_q[p] && ing_lb_piece_q[p].coherent && (nc_hit_s0[p] == '0)) begin
        alloc_evict_hold_s0 |= coh_hit_s0[p];
      end
    end
  end

  // PORT ARBITRATION
  logic [PORT_IDX_W-1:0] priority_port_q;
  logic [ NUM_PORTS-1:0] grant_s0;
  logic [PORT_IDX_W-1:0] grant_port_s0;

  always_comb begin
    grant_s0 = '0;
    grant_port_s0 = priority_port_q;
    if (placeable_s0[priority_port_q]) begin
      grant_s0[priority_port_q] = 1'b1;
    end else if (placeable_s0[~priority_port_q]) begin
      grant_s0[~priority_port_q] = 1'b1;
      grant_port_s0 = ~priority_port_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_port_q <= '0;
    end else if (grant_s0 != '0) begin
      priority_port_q <= ~grant_port_s0;
    end
  end

  // PLACEMENT OUTPUTS
  logic   [LINE_IDX_W-1:0] place_line_s0;
  piece_t                  grant_piece_s0;

  assign grant_piece_s0 = ing_lb_piece_q[grant_port_s0];
  assign place_line_s0 = merge_s0[grant_port_s0] ? merge_line_s0[grant_port_s0] : free_line_s0;

  assign lb_ing_piece_ready_s0 = grant_s0;
  assign lb_ing_place_s0.trk = trk_lb_free_idx_q;
  assign lb_ing_place_s0.line = place_line_s0;

  assign lb_trk_alloc_valid_s0 = (grant_s0 != '0);
  assign lb_trk_alloc_s0.port = grant_port_s0;
  assign lb_trk_alloc_s0.trk = trk_lb_free_idx_q;
  assign lb_trk_alloc_s0.line = place_line_s0;
  assign lb_trk_alloc_s0.piece = grant_piece_s0;

  assign alloc_line_place_valid_s0 = (grant_s0 != '0);
  assign alloc_line_place_s0.line = place_line_s0;
  assign alloc_line_place_s0.is_new = !merge_s0[grant_port_s0];
  assign alloc_line_place_s0.span = span_s0[grant_port_s0];
  assign alloc_line_place_s0.tag.line_addr = grant_piece_s0.line_addr;
  assign alloc_line_place_s0.tag.window = grant_piece_s0.window;
  assign alloc_line_place_s0.tag.coherent = grant_piece_s0.coherent;

endmodule
