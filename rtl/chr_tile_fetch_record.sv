// Record engine of the tile fetch: decodes the fed job's records into primitives.
module chr_tile_fetch_record
  import chr_pkg::*;
#(
    parameter  int unsigned StepWidth    = 17,
    parameter  int unsigned RecIdxWidth  = 7,
    parameter  int unsigned StateEntries = 8,
    localparam int unsigned EntryWidth   = $clog2(StateEntries)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Jobs in grant order
    input logic      job_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the job carries more than its primitives need
    input tile_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input addr_t     job_entry_addr_i, // TILE_TABLE + 8k
    input logic      resume_valid_i,   // a suspended job reopens
    input slot_t     resume_slot_i,
    input resume_t   resume_i,

    // Job of the slot in RASTER
    input slot_t                 act_i,
    input logic                  act_on_i,          // fed, entry read and not dropped
    input logic                  act_end_i,         // ends with its next PRIM_END
    input ctx_t                  act_ctx_i,
    input logic                  act_halt_i,
    input logic                  act_dropped_i,
    input logic                  act_killed_i,
    input logic                  act_err_i,
    input logic                  act_bad_i,
    input logic                  act_stop_i,
    input logic  [AddrWidth-7:0] act_stream_i,      // stream address / 64
    input logic  [AddrWidth-7:0] act_state_base_i,  // STATE_BASE / 64
    input logic  [         15:0] act_count_i,
    input logic  [StepWidth-1:0] act_arrived_i,     // records in the buffer
    input logic  [         15:0] act_next_rec_i,    // first record not sent
    input logic  [          7:0] act_state_idx_i,   // state index in force
    input logic                  stop_i,            // the fed job is stopped

    // Stream buffer read
    output logic                   buf_read_o,
    output logic [RecIdxWidth-1:0] buf_rec_o,
    input  logic [   LineBits-1:0] buf_rdata_i,

    // State cache
    output logic    [           7:0] look_idx_o,
    input  logic                     look_hit_i,
    input  logic                     look_pending_i,
    input  logic    [EntryWidth-1:0] look_entry_i,
    input  logic                     look_bad_i,
    input  logic                     look_err_i,
    input  rstate_t                  look_state_i,
    output logic                     miss_alloc_o,
    input  logic                     miss_done_i,
    input  logic    [EntryWidth-1:0] miss_entry_i,
    output logic                     pin_valid_o,
    output logic    [EntryWidth-1:0] pin_entry_o,
    input  logic                     fill_done_i,

    // Updates of the job's progress
    output logic                  close_o,
    output logic                  commit_valid_o,
    output logic  [StepWidth-1:0] commit_step_o,
    output logic                  state_valid_o,
    output logic                  trim_valid_o,
    output slot_t                 trim_slot_o,
    output logic  [         15:0] trim_rec_o,
    output logic  [          7:0] trim_state_idx_o,

    // Primitives to setup
    output logic  prim_valid_o,
    input  logic  prim_ready_i,
    output prim_t prim_o,

    output fault_evt_t fault_o
);

  `include "chr_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam logic [3:0] RecTriangle = 4'd1;
  localparam logic [3:0] RecState = 4'd2;
  localparam logic [3:0] RecEnd = 4'd3;

  typedef logic [AddrWidth-7:0] line_t;
  typedef logic [StepWidth-1:0] step_t;

  typedef enum logic [2:0] {
    DEC_TRI,
    DEC_STATE,
    DEC_END,
    DEC_FAULT,
    DEC_POISON,  // data came from a failed read
    DEC_MISS
  } decode_e;

  // JOB DESCRIPTIONS
  // Fields of each slot's job that only go out with its primitives
  logic [NumSlots-1:0][7:0] tx_q;
  logic [NumSlots-1:0][7:0] ty_q;
  logic [NumSlots-1:0] split_q;
  logic [NumSlots-1:0] half_q;
  logic [NumSlots-1:0][15:0] width_q;
  logic [NumSlots-1:0][15:0] height_q;
  addr_t [NumSlots-1:0] entry_addr_q;
  logic [NumSlots-1:0] restore_q;
  resume_t [NumSlots-1:0] resume_q;
  logic [NumSlots-1:0][7:0] start_state_q;  // state index of step 0

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q          <= '0;
      ty_q          <= '0;
      split_q       <= '0;
      half_q        <= '0;
      width_q       <= '0;
      height_q      <= '0;
      entry_addr_q  <= '0;
      restore_q     <= '0;
      resume_q      <= '0;
      start_state_q <= '0;
    end else if (job_valid_i) begin
      tx_q[job_i.slot]          <= job_i.tx;
      ty_q[job_i.slot]          <= job_i.ty;
      split_q[job_i.slot]       <= (job_i.pass.color_fmt == FMT_RGBA16F);
      half_q[job_i.slot]        <= job_i.half;
      width_q[job_i.slot]       <= job_i.pass.width;
      height_q[job_i.slot]      <= job_i.pass.height;
      entry_addr_q[job_i.slot]  <= job_entry_addr_i;
      restore_q[job_i.slot]     <= job_i.restore;
      resume_q[job_i.slot]      <= job_i.resume;
      start_state_q[job_i.slot] <= job_i.restore ? job_i.resume.state : 8'd0;
    end else if (resume_valid_i) begin
      restore_q[resume_slot_i]     <= 1'b1;
      resume_q[resume_slot_i]      <= resume_i;
      start_state_q[resume_slot_i] <= resume_i.state;
    end
  end

  logic  act_restore;
  step_t act_count;

  assign act_restore = restore_q[act_i];
  assign act_count   = step_t'(act_count_i);

  // Engine pipeline: issue, RAM read, decode
  step_t rd_step_d;
  step_t rd_step_q;
  logic p1_valid_d;
  logic p1_valid_q;
  step_t p1_step_d;
  step_t p1_step_q;
  logic p2_valid_d;
  logic p2_valid_q;
  step_t p2_step_d;
  step_t p2_step_q;
  logic [LineBits-1:0] p2_rec_d;
  logic [LineBits-1:0] p2_rec_q;
  logic wait_d;  // a state record is being read
  logic wait_q;
  logic pin_valid_d;
  logic pin_valid_q;
  logic [EntryWidth-1:0] pin_entry_d;
  logic [EntryWidth-1:0] pin_entry_q;

  assign buf_rec_o   = RecIdxWidth'(rd_step_q - 1'b1);
  assign pin_valid_o = pin_valid_q;
  assign pin_entry_o = pin_entry_q;

  // DECODE
  logic [3:0] rec_type;
  logic rec_last;
  logic state_step;
  logic [2:0] inv_w_bad;
  decode_e decode;
  addr_t fault_addr;
  step_t p2_rec_index;
  logic [7:0] look_idx;

  assign rec_type = p2_rec_q[3:0];
  assign rec_last = (p2_step_q == act_count);
  assign state_step = (p2_step_q == '0) || (rec_type == RecState);
  assign look_idx = (p2_step_q == '0) ? start_state_q[act_i] : p2_rec_q[15:8];
  assign look_idx_o = look_idx;
  assign p2_rec_index = p2_step_q - 1'b1;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic [8:0] sign_exp;
      sign_exp = p2_rec_q[32*(4+4*i)+23+:9];
      inv_w_bad[i] = sign_exp[8] || (sign_exp[7:0] == 8'h00) || (sign_exp[7:0] == 8'hFF);
    end
  end

  always_comb begin
    decode = DEC_FAULT;
    fault_addr = {act_stream_i + line_t'(p2_rec_index), 6'b0};
    if (state_step && !((p2_step_q != '0) && rec_last)) begin
      if (look_hit_i && look_err_i) begin
        decode = DEC_POISON;
      end else if (look_hit_i && look_bad_i) begin
        decode = DEC_FAULT;
        fault_addr = {act_state_base_i + line_t'(look_idx), 6'b0};
      end else if (look_hit_i) begin
        decode = DEC_STATE;
      end else begin
        decode = DEC_MISS;
      end
    end else if (rec_type == RecTriangle) begin
      decode = (rec_last || (inv_w_bad != '0)) ? DEC_FAULT : DEC_TRI;
    end else if (rec_type == RecEnd) begin
      decode = rec_last ? DEC_END : DEC_FAULT;
    end
  end

  // ENGINE CONTROL
  logic end_now;
  logic decode_now;
  logic miss;
  logic close;
  logic flush;
  logic issue;
  logic out_push_valid;
  logic out_push_ready;
  prim_t out_push_data;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(OutDepth+1)-1:0] in_flight;
  logic out_trim;
  prim_t out_head;
  logic [OutPtrWidth-1:0] out_second;  // entry behind the head
  fault_evt_t fault_d;
  fault_evt_t fault_q;

  assign end_now = act_on_i && act_end_i && out_push_ready && !out_trim;
  assign decode_now = p2_valid_q && !end_now && !out_trim;
  assign miss = decode_now && (decode == DEC_MISS);
  assign close = end_now || (decode_now && (decode inside {DEC_END, DEC_FAULT, DEC_POISON}));
  assign flush = close || miss;
  assign miss_alloc_o = miss && !look_pending_i;
  assign in_flight = out_count + p1_valid_q + p2_valid_q;
  assign issue = act_on_i && !act_end_i && !wait_q && (32'(in_flight) < OutDepth) &&
      (rd_step_q <= act_count) && (rd_step_q <= act_arrived_i);
  // The buffer is read without waiting for the decode, whose flush drops the read.
  assign buf_read_o = issue && (rd_step_q != '0);

  assign close_o = close;
  assign commit_valid_o = decode_now && (decode inside {DEC_TRI, DEC_STATE}) && (p2_step_q != '0);
  assign commit_step_o = p2_step_q;
  assign state_valid_o = decode_now && (decode == DEC_STATE);

  always_comb begin
    rd_step_d = rd_step_q;
    p1_valid_d = issue && !flush;
    p1_step_d = rd_step_q;
    p2_valid_d = p1_valid_q && !flush;
    p2_step_d = p1_step_q;
    p2_rec_d = buf_rdata_i;
    wait_d = wait_q && !fill_done_i;
    pin_valid_d = pin_valid_q;
    pin_entry_d = pin_entry_q;
    if (issue && !flush) begin
      rd_step_d = rd_step_q + 1'b1;
      if ((rd_step_q == '0) && act_restore) begin
        rd_step_d = step_t'(resume_q[act_i].rec) + 1'b1;
      end
    end
    if (close) begin
      rd_step_d = '0;
      wait_d = 1'b0;
      pin_valid_d = 1'b0;
    end else if (miss) begin
      rd_step_d = p2_step_q;
      if (look_pending_i) begin
        wait_d = !fill_done_i;
        pin_valid_d = 1'b1;
        pin_entry_d = look_entry_i;
      end else if (miss_done_i) begin
        wait_d = 1'b1;
        pin_valid_d = 1'b1;
        pin_entry_d = miss_entry_i;
      end
    end else if (decode_now && (decode == DEC_STATE)) begin
      pin_valid_d = 1'b0;
    end
  end

  // Fault
  always_comb begin
    fault_d = '0;
    fault_d.ctx = act_ctx_i;
    fault_d.cause = FAULT_BAD_RECORD;
    if (end_now) begin
      fault_d.valid = act_bad_i && !act_killed_i && !act_halt_i && !act_err_i;
      fault_d.addr  = entry_addr_q[act_i];
    end else if (decode_now && (decode == DEC_FAULT)) begin
      fault_d.valid = 1'b1;
      fault_d.addr  = fault_addr;
    end
  end

  // OUTPUT
  always_comb begin
    out_push_data = '0;
    out_push_data.slot = act_i;
    out_push_data.ctx = act_ctx_i;
    out_push_data.kind = PRIM_END;
    out_push_data.tx = tx_q[act_i];
    out_push_data.ty = ty_q[act_i];
    out_push_data.split = split_q[act_i];
    out_push_data.half = half_q[act_i];
    out_push_data.width = width_q[act_i];
    out_push_data.height = height_q[act_i];
    out_push_data.rec = act_next_rec_i;
    out_push_data.state_idx = act_state_idx_i;
    out_push_data.cut = end_now && act_stop_i && !act_killed_i && !act_halt_i &&
        !act_err_i && !act_bad_i && (act_count_i != '0);
    if (!end_now && (decode == DEC_TRI)) begin
      out_push_data.kind = PRIM_TRI;
      out_push_data.rec  = p2_rec_index[15:0];
      if (act_restore && (p2_rec_index[15:0] == resume_q[act_i].rec)) begin
        out_push_data.first_block = resume_q[act_i].block;
      end
      out_push_data.prim_id = p2_rec_q[31:8];
      for (int i = 0; i < 3; i++) begin
        out_push_data.v[i].x = p2_rec_q[32*(1+4*i)+:24];
        out_push_data.v[i].y = p2_rec_q[32*(2+4*i)+:24];
        out_push_data.v[i].z = p2_rec_q[32*(3+4*i)+:24];
        out_push_data.v[i].inv_w = p2_rec_q[32*(4+4*i)+:32];
      end
    end else if (!end_now && (decode == DEC_STATE)) begin
      out_push_data.kind = PRIM_STATE;
      out_push_data.state = look_state_i;
      out_push_data.state_idx = look_idx;
      if (p2_step_q != '0) begin
        out_push_data.rec = p2_rec_index[15:0];
      end
    end
  end

  assign out_push_valid = end_now || (decode_now && (decode != DEC_MISS));

  // OUTPUT QUEUE
  // In the clock after a stop the queue is cut back to the entry already
  // offered to setup, and the PRIM_END follows a clock later. The first
  // triangle of a restore is kept when it starts past block 0, because a
  // PRIM_END resumes at block 0. The stop is registered for the cut, which
  // keeps the fed slot's number out of the queue control. A job that closes
  // in the clock of its stop already has its PRIM_END queued and is not cut.
  prim_t [OutDepth-1:0] out_q;
  logic trim_q;
  logic [OutPtrWidth-1:0] out_rptr_q;
  logic [OutPtrWidth-1:0] out_wptr_q;
  logic [OutPtrWidth-1:0] out_wptr;
  logic [$clog2(OutDepth+1)-1:0] out_count_q;
  logic [$clog2(OutDepth+1)-1:0] out_kept;
  logic out_pop;

  assign out_head = out_q[out_rptr_q];
  assign out_second = out_rptr_q + 1'b1;
  assign out_trim = trim_q && (out_count_q > 1) &&
      !((out_q[out_second].kind == PRIM_TRI) && (out_q[out_second].first_block != '0));
  assign out_kept = out_trim ? $bits(out_kept)'(1) : out_count_q;
  assign out_wptr = out_trim ? out_second : out_wptr_q;
  assign out_pop = prim_valid_o && prim_ready_i;
  assign out_push_ready = (out_count_q != $bits(out_count_q)'(OutDepth));
  assign out_count = out_count_q;
  assign prim_valid_o = (out_count_q != '0);
  assign prim_o = out_head;

  assign trim_valid_o = out_trim;
  assign trim_slot_o = out_head.slot;
  assign trim_rec_o = out_q[out_second].rec;
  assign trim_state_idx_o = out_head.state_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q      <= 1'b0;
      out_rptr_q  <= '0;
      out_wptr_q  <= '0;
      out_count_q <= '0;
    end else begin
      trim_q      <= stop_i && !close;
      out_rptr_q  <= out_rptr_q + OutPtrWidth'(out_pop);
      out_wptr_q  <= out_wptr + OutPtrWidth'(out_push_valid);
      out_count_q <= out_kept - $bits(out_kept)'(out_pop) + $bits(out_kept)'(out_push_valid);
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (out_push_valid) begin
      out_q[out_wptr] <= out_push_data;
    end
  end

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q   <= '0;
      p1_valid_q  <= 1'b0;
      p1_step_q   <= '0;
      p2_valid_q  <= 1'b0;
      p2_step_q   <= '0;
      wait_q      <= 1'b0;
      pin_valid_q <= 1'b0;
      pin_entry_q <= '0;
      fault_q     <= '0;
    end else begin
      rd_step_q   <= rd_step_d;
      p1_valid_q  <= p1_valid_d;
      p1_step_q   <= p1_step_d;
      p2_valid_q  <= p2_valid_d;
      p2_step_q   <= p2_step_d;
      wait_q      <= wait_d;
      pin_valid_q <= pin_valid_d;
      pin_entry_q <= pin_entry_d;
      fault_q     <= fault_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    p2_rec_q <= p2_rec_d;
  end

  assign fault_o = fault_q;

  // ASSERTIONS
  `CHR_ASSERT_KNOWN(prim_ready_known, prim_ready_i)
  `CHR_ASSERT(out_has_room, out_push_valid |-> out_push_ready)
  `CHR_ASSERT(decode_active, p2_valid_q |-> act_on_i)
  `CHR_ASSERT(dropped_silent, act_dropped_i |-> !(p2_valid_q || end_now))
  `CHR_ASSERT(cut_only_stopped, out_push_valid && out_push_data.cut |-> act_stop_i)
  `CHR_ASSERT(
      restore_no_rewind,
      out_push_valid && act_restore && (out_push_data.kind == PRIM_TRI) |-> (out_push_data.rec >= resume_q[act_i].rec))
  `CHR_ASSERT(
      trim_one_job,
      out_trim |-> (out_head.slot == act_i) && (out_q[out_second].slot == act_i) && (out_q[out_second].kind != PRIM_END))
  `CHR_COVER(state_miss, miss)
  `CHR_COVER(state_hit, decode_now && (decode == DEC_STATE))
  `CHR_COVER(record_fault, decode_now && (decode == DEC_FAULT))
  `CHR_COVER(job_killed, end_now && act_killed_i)
  `CHR_COVER(job_cut, out_push_valid && out_push_data.cut)
  `CHR_COVER(stop_trimmed, out_trim)
  `CHR_COVER(restore_sent, out_push_valid && act_restore && (out_push_data.kind == PRIM_TRI))

endmodule
