// Read requests of the tile preparation: color rows, depth and plane chunks, and the save record.
module chr_tile_buf_load_req
  import chr_pkg::*;
  import chr_tile_buf_load_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job being prepared
    input  logic                     clear_i,        // the job's clear clock
    input  logic                     drop_i,
    input  slot_t                    slot_i,
    input  ctx_t                     ctx_i,
    input  gen_t                     gen_i,
    input  logic                     load_color_i,
    input  logic                     load_depth_i,
    input  logic                     restore_i,
    input  addr_t                    save_base_i,
    input  addr_t                    color_start_i,
    input  addr_t                    color_pitch_i,
    input  addr_t                    depth_tile_i,
    input  logic  [             5:0] rows_i,
    input  logic  [RowBeatWidth-1:0] row_mask_i,     // beats per row minus one
    input  logic  [  ChunkWidth-1:0] last_chunk_i,
    output logic                     active_o,       // a request is offered or still to come
    output logic                     orphan_o,       // offered before a drop, the last one
    output logic [NumContexts-1:0]   drop_o,         // reads made so far are no longer needed

    // MEMORY READS
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_present_i,  // the client offers it to the port
    input  logic                   rd_req_ready_i,
    output mem_rd_req_t            rd_req_o,
    input  logic [NumContexts-1:0] rd_room_i
);

  `include "chr_assert.svh"

  // The request is held in registers of its own, so that one already offered
  // when its job is dropped stays stable until the memory port takes it. It
  // is offered only while the port has room for its context, which falls
  // only when the port takes it, so an offered request is taken within a few
  // clocks. A request not yet offered at a drop is forgotten, and the next
  // job, which may be of another context, does not wait for it. The client
  // offers one slot's request at a time, so a request that the client has
  // not put before the port counts as not offered.
  logic                    req_active_d;
  logic                    req_active_q;
  logic                    req_orphan_d;
  logic                    req_orphan_q;
  kind_e                   req_kind_d;
  kind_e                   req_kind_q;
  logic  [            5:0] req_row_d;
  logic  [            5:0] req_row_q;
  logic  [ ChunkWidth-1:0] req_chunk_d;
  logic  [ ChunkWidth-1:0] req_chunk_q;
  addr_t                   req_addr_d;
  addr_t                   req_addr_q;
  logic  [MemLenWidth-1:0] req_len_d;
  logic  [MemLenWidth-1:0] req_len_q;
  ctx_t                    req_ctx_q;
  gen_t                    req_gen_q;
  slot_t                   req_slot_q;
  logic                    req_take;
  logic                    req_offered;

  assign rd_req_valid_o = req_active_q && rd_room_i[req_ctx_q];
  assign rd_req_o.ctx = req_ctx_q;
  assign rd_req_o.addr = req_addr_q;
  assign rd_req_o.tag = {req_gen_q, req_slot_q, req_kind_q};
  assign rd_req_o.exempt = 1'b0;
  assign req_take = rd_req_valid_o && rd_req_ready_i;
  assign req_offered = rd_req_valid_o && rd_req_present_i;
  assign active_o = req_active_q;
  assign orphan_o = req_orphan_q;

  // DROPPED READS
  // The port is told in the clock after the drop, or after the last request
  // offered before it is taken, so that every read of the job is covered. No
  // request is offered in that clock.
  logic drop_valid_d;
  logic drop_valid_q;
  ctx_t drop_ctx_d;
  ctx_t drop_ctx_q;

  assign drop_valid_d = req_orphan_q ? req_take : (drop_i && !(req_offered && !req_take));
  assign drop_ctx_d = req_orphan_q ? req_ctx_q : ctx_i;
  assign drop_o = drop_valid_q ? (NumContexts'(1) << drop_ctx_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    drop_ctx_q <= drop_ctx_d;
  end

  assign rd_req_o.len = req_len_q;

  always_comb begin
    case (req_kind_d)
      KIND_COLOR:  req_len_d = MemLenWidth'(row_mask_i);
      KIND_RECORD: req_len_d = MemLenWidth'(RecordBeats - 1);
      default:     req_len_d = MemLenWidth'(MaxBurst - 1);
    endcase
  end

  always_comb begin
    req_active_d = req_active_q;
    req_orphan_d = req_orphan_q;
    req_kind_d = req_kind_q;
    req_row_d = req_row_q;
    req_chunk_d = req_chunk_q;
    if (req_orphan_q) begin
      req_active_d = !req_take;
      req_orphan_d = !req_take;
    end else if (drop_i) begin
      req_active_d = req_offered && !req_take;
      req_orphan_d = req_offered && !req_take;
    end else if (clear_i) begin
      req_active_d = load_color_i || load_depth_i || restore_i;
      req_kind_d = restore_i ? KIND_PLANE : (load_color_i ? KIND_COLOR : KIND_DEPTH);
      req_row_d = '0;
      req_chunk_d = '0;
    end else if (req_take) begin
      case (req_kind_q)
        KIND_COLOR: begin
          req_row_d = req_row_q + 6'd1;
          if (req_row_d == rows_i) begin
            req_active_d = load_depth_i;
            req_kind_d   = KIND_DEPTH;
          end
        end
        KIND_RECORD: req_active_d = 1'b0;
        default: begin
          // The record follows the planes in the save area
          req_chunk_d = req_chunk_q + 1'b1;
          if (req_chunk_q == last_chunk_i) begin
            req_active_d = restore_i;
            req_kind_d   = KIND_RECORD;
          end
        end
      endcase
    end
  end

  // ADDRESSES
  // The next addresses are summed from registers alone, and the drop takes
  // no part in the choice, which keeps it off the adders. An address that
  // moves in the clock of a drop is never offered.
  addr_t row_next;
  addr_t chunk_next;
  logic  row_end;

  assign row_next = req_addr_q + color_pitch_i;
  assign chunk_next = req_addr_q + addr_t'(MaxBurst * BeatBytes);
  assign row_end = ((req_row_q + 6'd1) == rows_i);

  always_comb begin
    req_addr_d = req_addr_q;
    if (clear_i) begin
      req_addr_d = restore_i ? save_base_i : (load_color_i ? color_start_i : depth_tile_i);
    end else if (req_take) begin
      if (req_kind_q != KIND_COLOR) begin
        req_addr_d = chunk_next;
      end else if (row_end) begin
        req_addr_d = depth_tile_i;
      end else begin
        req_addr_d = row_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
      req_orphan_q <= 1'b0;
    end else begin
      req_active_q <= req_active_d;
      req_orphan_q <= req_orphan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_kind_q  <= req_kind_d;
    req_row_q   <= req_row_d;
    req_chunk_q <= req_chunk_d;
    req_addr_q  <= req_addr_d;
    if (!req_orphan_q) begin
      req_len_q <= req_len_d;
    end
    if (clear_i) begin
      req_ctx_q  <= ctx_i;
      req_gen_q  <= gen_i;
      req_slot_q <= slot_i;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(offer_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])
  `CHR_ASSERT(no_offer_at_drop, drop_valid_q |-> !rd_req_valid_o)
  `CHR_ASSERT(read_in_limit, rd_req_valid_o |-> ((32'(rd_req_o.len) + 1) * BeatBytes <= 4096))
endmodule
