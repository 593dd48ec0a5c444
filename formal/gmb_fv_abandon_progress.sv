// ============================================================================
// gmb_fv_abandon_progress.sv  Progress of abandoned windows at a cascade node
// ============================================================================

module gmb_fv_abandon_progress
  import gmb_pkg::*;
#(
    parameter bit IS_HEAD = 1'b0
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_in_valid,
    input logic                              i_in_stop,
    input tag_t                              i_in_tag,
    input logic       [LINE_GROUP_WIDTH-1:0] i_in_group,
    input logic                              i_out_valid,
    input logic                              i_out_stop,
    input tag_t                              i_out_tag,
    input logic       [LINE_GROUP_WIDTH-1:0] i_out_group,
    input window_id_t                        i_window_id,
    input logic                              i_record_valid,
    input logic       [ LINE_MODE_WIDTH-1:0] i_line_mode,
    input logic                              i_abandon,
    input window_id_t                        i_abandon_id
);

  localparam int NUM_WINDOWS = 2 ** WINDOW_ID_WIDTH;

  typedef struct packed {
    tag_t                        tag;
    logic [LINE_GROUP_WIDTH-1:0] group;
  } group_tag_t;

  logic                              token_in;
  logic                              token_out;
  logic                              output_free;
  logic                              window_end;
  logic       [     NUM_WINDOWS-1:0] abandoned_r;
  logic       [     NUM_WINDOWS-1:0] settled_r;
  group_tag_t                        held_tag_r;
  group_tag_t                        in_tag;
  group_tag_t                        out_tag;
  logic       [LINE_GROUP_WIDTH-1:0] last_group_r[NUM_WINDOWS];

  assign token_in    = !IS_HEAD && i_in_valid && !i_in_stop;
  assign token_out   = i_out_valid && !i_out_stop;
  assign output_free = !i_out_valid || !i_out_stop;
  assign in_tag      = '{tag: i_in_tag, group: i_in_group};
  assign out_tag     = '{tag: i_out_tag, group: i_out_group};
  assign window_end  = token_out && i_out_tag.last && i_out_group == last_group_r[i_out_tag.window];

  // Last group of each window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        last_group_r[w] <= '0;
      end
    end else if (i_record_valid) begin
      case (i_line_mode)
        LINE_MODE_WIDTH'(LINE_MODE_8): last_group_r[i_window_id] <= LINE_GROUP_WIDTH'(1);
        LINE_MODE_WIDTH'(LINE_MODE_16):
        last_group_r[i_window_id] <= LINE_GROUP_WIDTH'(MAX_GROUPS - 1);
        default: last_group_r[i_window_id] <= '0;
      endcase
    end
  end

  // ==========================================================================
  // Abandoned windows
  // ==========================================================================

  // A window counts as abandoned at this node from the cycle after its
  // slice abandons it until its last token has left the node. The clear
  // wins over a new abandonment so that a stale window never asks for
  // tokens that are gone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandoned_r <= '0;
      settled_r   <= '0;
    end else begin
      settled_r <= abandoned_r;
      if (i_abandon) begin
        abandoned_r[i_abandon_id] <= 1'b1;
      end
      if (i_record_valid) begin
        abandoned_r[i_window_id] <= 1'b0;
      end
      if (window_end) begin
        abandoned_r[i_out_tag.window] <= 1'b0;
      end
    end
  end

  // The body node parks at most one token, the last one it took
  always_ff @(posedge i_clk) begin
    if (token_in) begin
      held_tag_r <= in_tag;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (!IS_HEAD) begin : g_body
    logic unused_settled;
    assign unused_settled = ^settled_r;

    a_body_passes_abandoned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        token_in && abandoned_r[i_in_tag.window] && output_free
        |=> i_out_valid && out_tag == $past(
        in_tag
    ));

    a_body_releases_abandoned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_in_stop && abandoned_r[held_tag_r.tag.window] && output_free
        |=> i_out_valid && !i_in_stop && out_tag == $past(
        held_tag_r
    ));
  end else begin : g_head
    logic unused_input;
    assign unused_input = ^{i_in_valid, i_in_stop, in_tag, held_tag_r};

    a_head_sends_abandoned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (abandoned_r & settled_r) != '0 && output_free && !(window_end && abandoned_r[i_out_tag.window])
        |=> i_out_valid);
  end

endmodule
