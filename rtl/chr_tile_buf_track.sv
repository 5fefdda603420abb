// Write response tracking of the tile stores, shared by the store engines.
module chr_tile_buf_track
  import chr_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // STORES
    input  logic                open_i,
    input  slot_t               open_engine_i,
    input  ctx_t                open_ctx_i,
    input  logic                open_empty_i,
    output logic                free_o,
    input  logic                issue_i,
    input  slot_t               issue_engine_i,
    input  ctx_t                issue_ctx_i,
    input  logic [NumSlots-1:0] close_i,
    output logic                acked_o,
    output ctx_t                acked_ctx_o,

    // RESPONSES
    input logic        wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // error responses fault the context elsewhere
    input mem_wr_rsp_t wr_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "chr_assert.svh"

  localparam int unsigned NumTrackers = 4;
  localparam int unsigned TrackerWidth = $clog2(NumTrackers);
  localparam int unsigned CountBits = 16;

  // Each store waits until the responses of its context have caught up with
  // the request count at its last request. Responses of one context return in
  // order, so a running count per context is enough, even with the requests
  // of two engines interleaved.
  logic [ NumContexts-1:0][   CountBits-1:0] issued_d;
  logic [ NumContexts-1:0][   CountBits-1:0] issued_q;
  logic [ NumContexts-1:0][   CountBits-1:0] answered_d;
  logic [ NumContexts-1:0][   CountBits-1:0] answered_q;
  logic [ NumTrackers-1:0]                   track_valid_d;
  logic [ NumTrackers-1:0]                   track_valid_q;
  logic [ NumTrackers-1:0]                   track_closed_d;
  logic [ NumTrackers-1:0]                   track_closed_q;
  ctx_t [ NumTrackers-1:0]                   track_ctx_d;
  ctx_t [ NumTrackers-1:0]                   track_ctx_q;
  logic [ NumTrackers-1:0][   CountBits-1:0] track_mark_d;
  logic [ NumTrackers-1:0][   CountBits-1:0] track_mark_q;
  logic [    NumSlots-1:0][TrackerWidth-1:0] current_d;  // tracker of each engine's store
  logic [    NumSlots-1:0][TrackerWidth-1:0] current_q;
  logic [TrackerWidth-1:0]                   free_index;
  logic [ NumTrackers-1:0]                   track_done;
  logic                                      acked_d;
  logic                                      acked_q;
  ctx_t                                      acked_ctx_d;
  ctx_t                                      acked_ctx_q;

  always_comb begin
    free_o     = 1'b0;
    free_index = '0;
    for (int index = NumTrackers - 1; index >= 0; index--) begin
      if (!track_valid_q[index]) begin
        free_o     = 1'b1;
        free_index = TrackerWidth'(index);
      end
    end
  end

  for (genvar index = 0; index < NumTrackers; index++) begin : g_track
    logic [CountBits-1:0] margin;
    assign margin = answered_q[track_ctx_q[index]] - track_mark_q[index];
    assign track_done[index] = track_valid_q[index] && track_closed_q[index] &&
        !margin[CountBits-1];
  end

  always_comb begin
    issued_d = issued_q;
    answered_d = answered_q;
    track_valid_d = track_valid_q;
    track_closed_d = track_closed_q;
    track_ctx_d = track_ctx_q;
    track_mark_d = track_mark_q;
    current_d = current_q;
    acked_d = 1'b0;
    acked_ctx_d = acked_ctx_q;

    if (wr_rsp_valid_i) begin
      answered_d[wr_rsp_i.ctx] = answered_q[wr_rsp_i.ctx] + 1'b1;
    end

    // Acknowledge one store a clock
    for (int index = NumTrackers - 1; index >= 0; index--) begin
      if (track_done[index]) begin
        acked_d = 1'b1;
        acked_ctx_d = track_ctx_q[index];
      end
    end
    for (int index = 0; index < NumTrackers; index++) begin
      if (track_done[index]) begin
        track_valid_d[index] = 1'b0;
        break;
      end
    end

    // Request of a running store
    if (issue_i) begin
      issued_d[issue_ctx_i] = issued_q[issue_ctx_i] + 1'b1;
      track_mark_d[current_q[issue_engine_i]] = issued_d[issue_ctx_i];
    end

    // Last request of a running store
    for (int engine = 0; engine < NumSlots; engine++) begin
      if (close_i[engine] && track_valid_q[current_q[engine]]) begin
        track_closed_d[current_q[engine]] = 1'b1;
      end
    end

    // New store
    if (open_i) begin
      current_d[open_engine_i] = free_index;
      track_valid_d[free_index] = 1'b1;
      track_closed_d[free_index] = open_empty_i;
      track_ctx_d[free_index] = open_ctx_i;
      track_mark_d[free_index] = issued_q[open_ctx_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q       <= '0;
      answered_q     <= '0;
      track_valid_q  <= '0;
      track_closed_q <= '0;
      track_ctx_q    <= '0;
      track_mark_q   <= '0;
      current_q      <= '0;
      acked_q        <= 1'b0;
      acked_ctx_q    <= '0;
    end else begin
      issued_q       <= issued_d;
      answered_q     <= answered_d;
      track_valid_q  <= track_valid_d;
      track_closed_q <= track_closed_d;
      track_ctx_q    <= track_ctx_d;
      track_mark_q   <= track_mark_d;
      current_q      <= current_d;
      acked_q        <= acked_d;
      acked_ctx_q    <= acked_ctx_d;
    end
  end

  assign acked_o = acked_q;
  assign acked_ctx_o = acked_ctx_q;

  // ASSERTIONS
  `CHR_ASSERT(open_with_free_tracker, open_i |-> free_o)
  `CHR_ASSERT(no_issue_of_opening_engine, open_i && issue_i |-> (open_engine_i != issue_engine_i))
  `CHR_ASSERT(no_response_without_request,
              wr_rsp_valid_i |-> (answered_q[wr_rsp_i.ctx] != issued_q[wr_rsp_i.ctx]))
  `CHR_ASSERT_KNOWN(known_open, open_i)
  `CHR_ASSERT_KNOWN(known_response_valid, wr_rsp_valid_i)

endmodule
