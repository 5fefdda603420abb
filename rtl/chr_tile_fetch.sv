// Tile fetch: reads each job's table entry, primitive stream and state records.
module chr_tile_fetch
  import chr_pkg::*;
(
    input logic                   clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NumContexts-1:0] ctx_halt_i,

    // Jobs in grant order
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  tile_job_t job_i,

    // Slot in RASTER
    input logic  raster_go_i,
    input slot_t raster_slot_i,
    input  logic  preempt_valid_i,
    input  slot_t preempt_slot_i,
    output logic  fetch_done_o,
    output slot_t fetch_done_slot_o,

    // RdFetch client
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    input  mem_rd_rsp_t rd_rsp_i,

    // Primitives to setup
    output logic  prim_valid_o,
    input  logic  prim_ready_i,
    output prim_t prim_o,

    output fault_evt_t fault_o
);

  `include "chr_assert.svh"

  localparam int unsigned BeatsPerRec = LineBytes / AxiBeatBytes;
  localparam int unsigned BankWidth = $clog2(BeatsPerRec);
  localparam int unsigned RecsPerChunk = 8;
  localparam int unsigned ChunkShift = $clog2(RecsPerChunk);
  // Sixteen chunks per slot hold a whole tile of a typical pass before it is fed, and
  // leave the slot in RASTER enough records for a refill that waits behind the next
  // job's reads (about 550 clocks at a memory latency of 256).
  localparam int unsigned ChunksPerBuf = 16;  // reads in flight per job
  localparam int unsigned RecsPerBuf = RecsPerChunk * ChunksPerBuf;
  localparam int unsigned RecIdxWidth = $clog2(RecsPerBuf);
  localparam int unsigned ChunkIdxWidth = $clog2(ChunksPerBuf);
  localparam int unsigned OutstandingWidth = $clog2(ChunksPerBuf + 1);
  localparam int unsigned BufDepth = NumSlots * RecsPerBuf;
  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned StepWidth = 17;  // step 0 is state 0, step j+1 is record j
  localparam int unsigned ChunkWidth = 15;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam int unsigned StateEntries = 8;
  localparam int unsigned StateEntryWidth = $clog2(StateEntries);
  localparam logic [1:0] TagTable = 2'd0;
  localparam logic [1:0] TagStream = 2'd1;
  localparam logic [1:0] TagState = 2'd2;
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

  // HALT
  logic [NumContexts-1:0] halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= ctx_halt_i;
    end
  end

  // Pass parity per context, so that state records of the previous pass stay usable
  logic [NumContexts-1:0] pass_par_d;
  logic [NumContexts-1:0] pass_par_q;
  logic job_pass;

  // JOBS
  logic [NumSlots-1:0] pass_d;
  logic [NumSlots-1:0] pass_q;
  logic [NumSlots-1:0] open_d;
  logic [NumSlots-1:0] open_q;
  logic [NumSlots-1:0] known_d;  // table entry read
  logic [NumSlots-1:0] known_q;
  logic [NumSlots-1:0] killed_d;
  logic [NumSlots-1:0] killed_q;
  logic [NumSlots-1:0] err_d;  // a read of the job failed
  logic [NumSlots-1:0] err_q;
  logic [NumSlots-1:0] bad_d;  // misaligned stream address
  logic [NumSlots-1:0] bad_q;
  ctx_t [NumSlots-1:0] ctx_d;
  ctx_t [NumSlots-1:0] ctx_q;
  logic [NumSlots-1:0][7:0] tx_d;
  logic [NumSlots-1:0][7:0] tx_q;
  logic [NumSlots-1:0][7:0] ty_d;
  logic [NumSlots-1:0][7:0] ty_q;
  logic [NumSlots-1:0] split_d;
  logic [NumSlots-1:0] split_q;
  logic [NumSlots-1:0] half_d;
  logic [NumSlots-1:0] half_q;
  logic [NumSlots-1:0][15:0] width_d;
  logic [NumSlots-1:0][15:0] width_q;
  logic [NumSlots-1:0][15:0] height_d;
  logic [NumSlots-1:0][15:0] height_q;
  line_t [NumSlots-1:0] state_base_d;
  line_t [NumSlots-1:0] state_base_q;
  addr_t [NumSlots-1:0] entry_addr_d;
  addr_t [NumSlots-1:0] entry_addr_q;
  line_t [NumSlots-1:0] stream_d;
  line_t [NumSlots-1:0] stream_q;
  logic [NumSlots-1:0][15:0] count_d;
  logic [NumSlots-1:0][15:0] count_q;
  logic [NumSlots-1:0][ChunkWidth-1:0] chunks_d;  // stream reads issued
  logic [NumSlots-1:0][ChunkWidth-1:0] chunks_q;
  step_t [NumSlots-1:0] arrived_d;  // records in the buffer, in order
  step_t [NumSlots-1:0] arrived_q;
  step_t [NumSlots-1:0] committed_d;  // records sent on
  step_t [NumSlots-1:0] committed_q;
  logic [NumSlots-1:0][OutstandingWidth-1:0] outstanding_d;  // stream reads in flight
  logic [NumSlots-1:0][OutstandingWidth-1:0] outstanding_q;
  logic [NumSlots-1:0] dropped_d;  // closes once its reads are back
  logic [NumSlots-1:0] dropped_q;
  logic [NumSlots-1:0] stop_d;  // ends with a cut PRIM_END
  logic [NumSlots-1:0] stop_q;
  logic [NumSlots-1:0] restore_d;
  logic [NumSlots-1:0] restore_q;
  resume_t [NumSlots-1:0] resume_d;
  resume_t [NumSlots-1:0] resume_q;
  logic [NumSlots-1:0][15:0] next_rec_d;  // first record not sent
  logic [NumSlots-1:0][15:0] next_rec_q;
  logic [NumSlots-1:0][7:0] state_idx_d;  // state index in force
  logic [NumSlots-1:0][7:0] state_idx_q;
  logic [NumSlots-1:0][7:0] start_state_d;  // state index of step 0
  logic [NumSlots-1:0][7:0] start_state_q;

  // Flags of each slot's job formed a clock ahead for the engine, whose
  // decode path starts at the fed slot's number.
  logic [NumSlots-1:0] live_d;  // open, entry read and not dropped
  logic [NumSlots-1:0] live_q;
  logic [NumSlots-1:0] ending_d;  // the job ends with its next PRIM_END
  logic [NumSlots-1:0] ending_q;

  logic job_take;
  logic table_job_ready;
  logic [15:0] job_tile;

  assign job_ready_o = !open_q[job_i.slot] && (outstanding_q[job_i.slot] == '0) && table_job_ready;
  assign job_take = job_valid_i && job_ready_o;
  assign job_tile = job_i.index;

  // TABLE
  logic entry_valid;
  slot_t entry_slot;
  logic entry_skip;
  logic entry_err;
  addr_t entry_stream;
  logic [15:0] entry_count;
  logic table_want;
  logic table_grant;
  mem_rd_req_t table_req;
  logic table_rsp_valid;

  // Response beat, registered
  logic rsp_valid_q;
  mem_rd_rsp_t rsp_q;
  logic [NumContexts-1:0][7:0] beat_d;
  logic [NumContexts-1:0][7:0] beat_q;
  logic [7:0] rsp_beat;
  logic [1:0] rsp_kind;

  assign rsp_beat = beat_q[rsp_q.ctx];
  assign rsp_kind = rsp_q.tag[MemTagWidth-1-:2];

  chr_tile_fetch_table u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_take),
      .job_ready_o     (table_job_ready),
      .job_slot_i      (job_i.slot),
      .job_ctx_i       (job_i.pass.ctx),
      .job_entry_addr_i(job_i.pass.tile_table + {13'b0, job_tile, 3'b0}),
      .job_group_i     (job_tile[15:3]),
      .job_tiles_x_i   (job_i.pass.tiles_x),
      .job_tiles_y_i   (job_i.pass.tiles_y),
      .job_first_i     (job_i.first_of_pass),
      .killed_i        (killed_q),
      .inval_i         (halt_q),
      .entry_valid_o   (entry_valid),
      .entry_slot_o    (entry_slot),
      .entry_skip_o    (entry_skip),
      .entry_err_o     (entry_err),
      .entry_stream_o  (entry_stream),
      .entry_count_o   (entry_count),
      .want_o          (table_want),
      .grant_i         (table_grant),
      .req_o           (table_req),
      .rsp_valid_i     (table_rsp_valid),
      .rsp_ctx_i       (rsp_q.ctx),
      .rsp_parity_i    (rsp_q.tag[0]),
      .rsp_beat_i      (rsp_beat[$clog2(BeatsPerRec)-1:0]),
      .rsp_data_i      (rsp_q.data),
      .rsp_last_i      (rsp_q.last),
      .rsp_err_i       (rsp_q.err)
  );

  assign table_rsp_valid = rsp_valid_q && (rsp_kind == TagTable);

  // ACTIVE JOB
  slot_t act;
  logic  act_on;
  logic  act_end;
  ctx_t  act_ctx;
  step_t act_count;

  assign act = raster_slot_i;
  assign act_on = raster_go_i && live_q[act];
  assign act_ctx = ctx_q[act];
  assign act_count = step_t'(count_q[act]);
  assign act_end = ending_q[act] || halt_q[act_ctx];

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
  logic [StateEntryWidth-1:0] pin_entry_d;
  logic [StateEntryWidth-1:0] pin_entry_q;

  // STATE CACHE
  logic [7:0] look_idx;
  logic look_hit;
  logic look_pending;
  logic [StateEntryWidth-1:0] look_entry;
  logic look_bad;
  logic look_err;
  rstate_t look_state;
  logic miss_alloc;
  logic miss_done;
  logic [StateEntryWidth-1:0] miss_entry;
  logic hint_valid;
  ctx_t hint_ctx;
  logic hint_pass;
  line_t hint_base;
  logic [7:0] hint_idx;
  logic state_want;
  logic state_grant;
  mem_rd_req_t state_req;
  logic state_rsp_valid;
  logic fill_done;

  chr_tile_fetch_state #(
      .Entries(StateEntries)
  ) u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .look_ctx_i    (act_ctx),
      .look_pass_i   (pass_q[act]),
      .look_base_i   (state_base_q[act]),
      .look_idx_i    (look_idx),
      .look_hit_o    (look_hit),
      .look_pending_o(look_pending),
      .look_entry_o  (look_entry),
      .look_bad_o    (look_bad),
      .look_err_o    (look_err),
      .look_state_o  (look_state),
      .miss_alloc_i  (miss_alloc),
      .miss_done_o   (miss_done),
      .miss_entry_o  (miss_entry),
      .pin_valid_i   (pin_valid_q),
      .pin_entry_i   (pin_entry_q),
      .hint_valid_i  (hint_valid),
      .hint_ctx_i    (hint_ctx),
      .hint_pass_i   (hint_pass),
      .hint_base_i   (hint_base),
      .hint_idx_i    (hint_idx),
      .inval_i       (halt_q),
      .forget_valid_i(job_take && job_i.first_of_pass),
      .forget_ctx_i  (job_i.pass.ctx),
      .forget_pass_i (job_pass),
      .want_o        (state_want),
      .grant_i       (state_grant),
      .req_o         (state_req),
      .rsp_valid_i   (state_rsp_valid),
      .rsp_entry_i   (rsp_q.tag[StateEntryWidth-1:0]),
      .rsp_beat_i    (rsp_beat),
      .rsp_data_i    (rsp_q.data),
      .rsp_last_i    (rsp_q.last),
      .rsp_err_i     (rsp_q.err),
      .fill_done_o   (fill_done)
  );

  assign state_rsp_valid = rsp_valid_q && (rsp_kind == TagState);

  assign job_pass = pass_par_q[job_i.pass.ctx] ^ job_i.first_of_pass;

  always_comb begin
    pass_par_d = pass_par_q;
    if (job_take) begin
      pass_par_d[job_i.pass.ctx] = job_pass;
    end
  end

  // STREAM BUFFER
  logic [SlotWidth-1:0] rsp_slot;
  logic [ChunkIdxWidth-1:0] rsp_chunk;
  logic [ChunkShift-1:0] rsp_rec;
  logic [BankWidth-1:0] rsp_bank;
  logic stream_rsp;
  logic stream_write;
  logic buf_read;
  logic [$clog2(BufDepth)-1:0] buf_raddr;
  logic [$clog2(BufDepth)-1:0] buf_waddr;
  logic [LineBits-1:0] buf_rdata;
  logic [RecIdxWidth-1:0] rec_slot;

  assign rsp_slot = rsp_q.tag[ChunkIdxWidth+:SlotWidth];
  assign rsp_chunk = rsp_q.tag[ChunkIdxWidth-1:0];
  assign rsp_rec = ChunkShift'(rsp_beat >> BankWidth);
  assign rsp_bank = rsp_beat[BankWidth-1:0];
  assign stream_rsp = rsp_valid_q && (rsp_kind == TagStream);
  assign stream_write = stream_rsp && !killed_q[rsp_slot];
  assign buf_waddr = {rsp_slot, rsp_chunk, rsp_rec};
  assign rec_slot = RecIdxWidth'(rd_step_q - 1'b1);
  assign buf_raddr = {act, rec_slot};

  for (genvar bank = 0; bank < BeatsPerRec; bank++) begin : g_bank
    chr_ram_1r1w #(
        .Width(AxiDataWidth),
        .Depth(BufDepth)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (buf_read),
        .raddr_i(buf_raddr),
        .rdata_o(buf_rdata[bank*AxiDataWidth+:AxiDataWidth]),
        .we_i   (stream_write && (rsp_bank == BankWidth'(bank))),
        .waddr_i(buf_waddr),
        .wdata_i(rsp_q.data)
    );
  end

  // State records found in arriving stream data are fetched ahead
  always_comb begin
    hint_valid = 1'b0;
    hint_ctx   = rsp_q.ctx;
    hint_pass  = pass_q[rsp_slot];
    hint_base  = state_base_q[rsp_slot];
    hint_idx   = rsp_q.data[15:8];
    if (job_take) begin
      hint_valid = 1'b1;
      hint_ctx   = job_i.pass.ctx;
      hint_pass  = job_pass;
      hint_base  = job_i.pass.state_base[AddrWidth-1:6];
      hint_idx   = job_i.restore ? job_i.resume.state : 8'd0;
    end else if (stream_write && (rsp_bank == '0) && (rsp_q.data[3:0] == RecState)) begin
      hint_valid = 1'b1;
    end
  end

  // DECODE
  logic [3:0] rec_type;
  logic rec_last;
  logic state_step;
  logic [2:0] inv_w_bad;
  decode_e decode;
  addr_t fault_addr;
  step_t p2_rec_index;

  assign rec_type = p2_rec_q[3:0];
  assign rec_last = (p2_step_q == act_count);
  assign state_step = (p2_step_q == '0) || (rec_type == RecState);
  assign look_idx = (p2_step_q == '0) ? start_state_q[act] : p2_rec_q[15:8];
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
    fault_addr = {stream_q[act] + line_t'(p2_rec_index), 6'b0};
    if (state_step && !((p2_step_q != '0) && rec_last)) begin
      if (look_hit && look_err) begin
        decode = DEC_POISON;
      end else if (look_hit && look_bad) begin
        decode = DEC_FAULT;
        fault_addr = {state_base_q[act] + line_t'(look_idx), 6'b0};
      end else if (look_hit) begin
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
  logic stop_now;  // the fed job is stopped
  prim_t out_head;
  logic [OutPtrWidth-1:0] out_second;  // entry behind the head
  fault_evt_t fault_d;
  fault_evt_t fault_q;

  assign stop_now = preempt_valid_i && open_q[preempt_slot_i] && raster_go_i &&
      (raster_slot_i == preempt_slot_i);
  assign end_now = act_on && act_end && out_push_ready && !out_trim;
  assign decode_now = p2_valid_q && !end_now && !out_trim;
  assign miss = decode_now && (decode == DEC_MISS);
  assign close = end_now || (decode_now && (decode inside {DEC_END, DEC_FAULT, DEC_POISON}));
  assign flush = close || miss;
  assign miss_alloc = miss && !look_pending;
  assign in_flight = out_count + p1_valid_q + p2_valid_q;
  assign issue = act_on && !act_end && !wait_q && (32'(in_flight) < OutDepth) &&
      (rd_step_q <= act_count) && (rd_step_q <= arrived_q[act]);
  // The buffer is read without waiting for the decode, whose flush drops the read.
  assign buf_read = issue && (rd_step_q != '0);

  always_comb begin
    rd_step_d = rd_step_q;
    p1_valid_d = issue && !flush;
    p1_step_d = rd_step_q;
    p2_valid_d = p1_valid_q && !flush;
    p2_step_d = p1_step_q;
    p2_rec_d = buf_rdata;
    wait_d = wait_q && !fill_done;
    pin_valid_d = pin_valid_q;
    pin_entry_d = pin_entry_q;
    if (issue && !flush) begin
      rd_step_d = rd_step_q + 1'b1;
      if ((rd_step_q == '0) && restore_q[act]) begin
        rd_step_d = step_t'(resume_q[act].rec) + 1'b1;
      end
    end
    if (close) begin
      rd_step_d = '0;
      wait_d = 1'b0;
      pin_valid_d = 1'b0;
    end else if (miss) begin
      rd_step_d = p2_step_q;
      if (look_pending) begin
        wait_d = !fill_done;
        pin_valid_d = 1'b1;
        pin_entry_d = look_entry;
      end else if (miss_done) begin
        wait_d = 1'b1;
        pin_valid_d = 1'b1;
        pin_entry_d = miss_entry;
      end
    end else if (decode_now && (decode == DEC_STATE)) begin
      pin_valid_d = 1'b0;
    end
  end

  // Fault
  always_comb begin
    fault_d = '0;
    fault_d.ctx = act_ctx;
    fault_d.cause = FAULT_BAD_RECORD;
    if (end_now) begin
      fault_d.valid = bad_q[act] && !killed_q[act] && !halt_q[act_ctx] && !err_q[act];
      fault_d.addr  = entry_addr_q[act];
    end else if (decode_now && (decode == DEC_FAULT)) begin
      fault_d.valid = 1'b1;
      fault_d.addr  = fault_addr;
    end
  end

  // OUTPUT
  always_comb begin
    out_push_data = '0;
    out_push_data.slot = act;
    out_push_data.ctx = act_ctx;
    out_push_data.kind = PRIM_END;
    out_push_data.tx = tx_q[act];
    out_push_data.ty = ty_q[act];
    out_push_data.split = split_q[act];
    out_push_data.half = half_q[act];
    out_push_data.width = width_q[act];
    out_push_data.height = height_q[act];
    out_push_data.rec = next_rec_q[act];
    out_push_data.state_idx = state_idx_q[act];
    out_push_data.cut = end_now && stop_q[act] && !killed_q[act] && !halt_q[act_ctx] &&
        !err_q[act] && !bad_q[act] && (count_q[act] != '0);
    if (!end_now && (decode == DEC_TRI)) begin
      out_push_data.kind = PRIM_TRI;
      out_push_data.rec = p2_rec_index[15:0];
      if (restore_q[act] && (p2_rec_index[15:0] == resume_q[act].rec)) begin
        out_push_data.first_block = resume_q[act].block;
      end
      out_push_data.prim_id = p2_rec_q[31:8];
      for (int i = 0; i < 3; i++) begin
        out_push_data.v[i].x = p2_rec_q[32*(1+4*i)+:24];
        out_push_data.v[i].y = p2_rec_q[32*(2+4*i)+:24];
        out_push_data.v[i].z = p2_rec_q[32*(3+4*i)+:24];
        out_push_data.v[i].inv_w = p2_rec_q[32*(4+4*i)+:32];
      end
    end else if (!end_now && (decode == DEC_STATE)) begin
      out_push_data.kind  = PRIM_STATE;
      out_push_data.state = look_state;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q      <= 1'b0;
      out_rptr_q  <= '0;
      out_wptr_q  <= '0;
      out_count_q <= '0;
    end else begin
      trim_q      <= stop_now && !close;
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

  // READ REQUESTS
  logic [NumSlots-1:0] stream_want;
  logic [NumSlots-1:0] stream_grant;
  mem_rd_req_t [NumSlots-1:0] stream_req;
  logic req_push_ready;
  logic req_push_valid;
  mem_rd_req_t req_push_data;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [ChunkWidth-1:0] total;
      logic [15:0] left;
      logic [ChunkShift:0] recs;
      total = ChunkWidth'(({1'b0, count_q[s]} + 17'(RecsPerChunk - 1)) >> ChunkShift);
      left = count_q[s] - 16'({chunks_q[s], {ChunkShift{1'b0}}});
      recs = (left >= 16'(RecsPerChunk)) ? (ChunkShift + 1)'(RecsPerChunk) : left[ChunkShift:0];
      stream_want[s] = open_q[s] && known_q[s] && !killed_q[s] && !halt_q[ctx_q[s]] &&
          !err_q[s] && !bad_q[s] && (chunks_q[s] < total) &&
          (16'(chunks_q[s]) < 16'(committed_q[s] >> ChunkShift) + 16'(ChunksPerBuf));
      stream_req[s].ctx = ctx_q[s];
      stream_req[s].addr = {stream_q[s] + line_t'({chunks_q[s], {ChunkShift{1'b0}}}), 6'b0};
      stream_req[s].len = MemLenWidth'(recs) * MemLenWidth'(BeatsPerRec) - 1'b1;
      stream_req[s].exempt = 1'b0;
      stream_req[s].tag = {
        TagStream,
        (MemTagWidth - 2 - SlotWidth - ChunkIdxWidth)'(0),
        slot_t'(s),
        chunks_q[s][ChunkIdxWidth-1:0]
      };
    end
  end

  // Fixed priority: state records, table lines, then the stream of the slot
  // in RASTER ahead of the other. A job waiting for RASTER fills its whole buffer,
  // because a tile's first records last fewer clocks than one memory latency.
  // Responses return in request order, so a refill issued after those reads
  // still waits for them.
  always_comb begin
    state_grant = 1'b0;
    table_grant = 1'b0;
    stream_grant = '0;
    req_push_valid = 1'b0;
    req_push_data = stream_req[act];
    if (req_push_ready) begin
      if (state_want) begin
        state_grant = 1'b1;
        req_push_valid = 1'b1;
        req_push_data = state_req;
      end else if (table_want) begin
        table_grant = 1'b1;
        req_push_valid = 1'b1;
        req_push_data = table_req;
      end else if (stream_want[act]) begin
        stream_grant[act] = 1'b1;
        req_push_valid = 1'b1;
        req_push_data = stream_req[act];
      end else begin
        for (int s = NumSlots - 1; s >= 0; s--) begin
          if (stream_want[s]) begin
            stream_grant = '0;
            stream_grant[s] = 1'b1;
            req_push_valid = 1'b1;
            req_push_data = stream_req[s];
          end
        end
      end
    end
  end

  // The chosen request is registered before the queue, which keeps the
  // decode and the request choice out of the queue's write enables. Room is
  // counted with the registered request.
  localparam int unsigned ReqDepth = 3;

  logic req_pipe_valid_q;
  mem_rd_req_t req_pipe_q;
  logic [$clog2(ReqDepth+1)-1:0] req_count;

  assign req_push_ready = (32'(req_count) + 32'(req_pipe_valid_q)) < ReqDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pipe_valid_q <= 1'b0;
    end else begin
      req_pipe_valid_q <= req_push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q <= req_push_data;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // room is counted above
  chr_fifo #(
      .Width($bits(mem_rd_req_t)),
      .Depth(ReqDepth)
  ) u_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_pipe_valid_q),
      .push_ready_o(),
      .push_data_i (req_pipe_q),
      .pop_valid_o (rd_req_valid_o),
      .pop_ready_i (rd_req_ready_i),
      .pop_data_o  (rd_req_o),
      .count_o     (req_count),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // JOB STATE
  always_comb begin
    open_d = open_q;
    pass_d = pass_q;
    known_d = known_q;
    killed_d = killed_q;
    err_d = err_q;
    bad_d = bad_q;
    ctx_d = ctx_q;
    tx_d = tx_q;
    ty_d = ty_q;
    split_d = split_q;
    half_d = half_q;
    width_d = width_q;
    height_d = height_q;
    state_base_d = state_base_q;
    entry_addr_d = entry_addr_q;
    stream_d = stream_q;
    count_d = count_q;
    chunks_d = chunks_q;
    arrived_d = arrived_q;
    committed_d = committed_q;
    outstanding_d = outstanding_q;
    dropped_d = dropped_q;
    stop_d = stop_q;
    restore_d = restore_q;
    resume_d = resume_q;
    next_rec_d = next_rec_q;
    state_idx_d = state_idx_q;
    start_state_d = start_state_q;

    for (int s = 0; s < NumSlots; s++) begin
      if (open_q[s] && halt_q[ctx_q[s]]) begin
        killed_d[s] = 1'b1;
      end
      if (stream_grant[s]) begin
        chunks_d[s] = chunks_q[s] + 1'b1;
      end
      if (stream_grant[s] && !(stream_rsp && rsp_q.last && (rsp_slot == slot_t'(s)))) begin
        outstanding_d[s] = outstanding_q[s] + 1'b1;
      end else if (!stream_grant[s] && stream_rsp && rsp_q.last && (rsp_slot == slot_t'(s))) begin
        outstanding_d[s] = outstanding_q[s] - 1'b1;
      end
    end

    // Arrivals
    if (stream_write && (rsp_bank == BankWidth'(BeatsPerRec - 1))) begin
      arrived_d[rsp_slot] = arrived_q[rsp_slot] + 1'b1;
    end
    if (stream_rsp && rsp_q.err) begin
      err_d[rsp_slot] = 1'b1;
    end

    // Table entry
    if (entry_valid) begin
      known_d[entry_slot] = 1'b1;
      if (!entry_skip) begin
        stream_d[entry_slot] = entry_stream[AddrWidth-1:6];
        count_d[entry_slot] = entry_count;
        err_d[entry_slot] = err_q[entry_slot] || entry_err;
        bad_d[entry_slot] = !entry_err && (entry_count != '0) && (entry_stream[5:0] != '0);
      end
    end

    // Commit and close
    if (decode_now && (decode inside {DEC_TRI, DEC_STATE}) && (p2_step_q != '0)) begin
      committed_d[act] = p2_step_q;
      next_rec_d[act]  = p2_step_q[15:0];
    end
    if (decode_now && (decode == DEC_STATE)) begin
      state_idx_d[act] = look_idx;
    end
    if (out_trim) begin
      next_rec_d[out_head.slot]  = out_q[out_second].rec;
      state_idx_d[out_head.slot] = out_head.state_idx;
    end
    if (close) begin
      open_d[act] = 1'b0;
    end

    // Preemption
    // The job being fed stops at its next record. Any other open job is
    // dropped: it is killed, sends nothing, and closes once its stream
    // reads have returned. A job already closed has sent its PRIM_END.
    if (preempt_valid_i && open_q[preempt_slot_i]) begin
      if (stop_now) begin
        stop_d[preempt_slot_i] = 1'b1;
      end else begin
        killed_d[preempt_slot_i]  = 1'b1;
        dropped_d[preempt_slot_i] = 1'b1;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (dropped_q[s] && known_q[s] && (outstanding_q[s] == '0) && !stream_grant[s]) begin
        open_d[s]    = 1'b0;
        dropped_d[s] = 1'b0;
      end
    end

    // New job
    if (job_take) begin
      open_d[job_i.slot] = 1'b1;
      pass_d[job_i.slot] = job_pass;
      known_d[job_i.slot] = 1'b0;
      killed_d[job_i.slot] = 1'b0;
      err_d[job_i.slot] = 1'b0;
      bad_d[job_i.slot] = 1'b0;
      ctx_d[job_i.slot] = job_i.pass.ctx;
      tx_d[job_i.slot] = job_i.tx;
      ty_d[job_i.slot] = job_i.ty;
      split_d[job_i.slot] = (job_i.pass.color_fmt == FMT_RGBA16F);
      half_d[job_i.slot] = job_i.half;
      width_d[job_i.slot] = job_i.pass.width;
      height_d[job_i.slot] = job_i.pass.height;
      state_base_d[job_i.slot] = job_i.pass.state_base[AddrWidth-1:6];
      entry_addr_d[job_i.slot] = job_i.pass.tile_table + {13'b0, job_tile, 3'b0};
      count_d[job_i.slot] = '0;
      chunks_d[job_i.slot] = '0;
      arrived_d[job_i.slot] = '0;
      committed_d[job_i.slot] = '0;
      dropped_d[job_i.slot] = 1'b0;
      stop_d[job_i.slot] = 1'b0;
      restore_d[job_i.slot] = job_i.restore;
      resume_d[job_i.slot] = job_i.resume;
      next_rec_d[job_i.slot] = '0;
      state_idx_d[job_i.slot] = '0;
      start_state_d[job_i.slot] = job_i.restore ? job_i.resume.state : 8'd0;

      // A restore reads its stream from the chunk of the resume record on.
      if (job_i.restore) begin
        chunks_d[job_i.slot] = ChunkWidth'(job_i.resume.rec >> ChunkShift);
        arrived_d[job_i.slot] = step_t'({job_i.resume.rec[15:ChunkShift], {ChunkShift{1'b0}}});
        committed_d[job_i.slot] = arrived_d[job_i.slot];
        next_rec_d[job_i.slot] = job_i.resume.rec;
        state_idx_d[job_i.slot] = job_i.resume.state;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      live_d[s] = open_d[s] && known_d[s] && !dropped_d[s];
      ending_d[s] = killed_d[s] || err_d[s] || bad_d[s] || (count_d[s] == '0) || stop_d[s];
    end
  end

  // Beat counters, per context because bursts of one context arrive in order
  always_comb begin
    beat_d = beat_q;
    if (rsp_valid_q) begin
      beat_d[rsp_q.ctx] = rsp_q.last ? 8'd0 : rsp_beat + 1'b1;
    end
  end

  assign rd_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      pass_q        <= '0;
      pass_par_q    <= '0;
      known_q       <= '0;
      killed_q      <= '0;
      err_q         <= '0;
      bad_q         <= '0;
      ctx_q         <= '0;
      tx_q          <= '0;
      ty_q          <= '0;
      split_q       <= '0;
      half_q        <= '0;
      width_q       <= '0;
      height_q      <= '0;
      state_base_q  <= '0;
      entry_addr_q  <= '0;
      stream_q      <= '0;
      count_q       <= '0;
      chunks_q      <= '0;
      arrived_q     <= '0;
      committed_q   <= '0;
      outstanding_q <= '0;
      dropped_q     <= '0;
      stop_q        <= '0;
      restore_q     <= '0;
      resume_q      <= '0;
      next_rec_q    <= '0;
      state_idx_q   <= '0;
      start_state_q <= '0;
      live_q        <= '0;
      ending_q      <= '1;
      beat_q        <= '0;
      rsp_valid_q   <= 1'b0;
      rd_step_q     <= '0;
      p1_valid_q    <= 1'b0;
      p1_step_q     <= '0;
      p2_valid_q    <= 1'b0;
      p2_step_q     <= '0;
      wait_q        <= 1'b0;
      pin_valid_q   <= 1'b0;
      pin_entry_q   <= '0;
      fault_q       <= '0;
    end else begin
      open_q        <= open_d;
      pass_q        <= pass_d;
      pass_par_q    <= pass_par_d;
      known_q       <= known_d;
      killed_q      <= killed_d;
      err_q         <= err_d;
      bad_q         <= bad_d;
      ctx_q         <= ctx_d;
      tx_q          <= tx_d;
      ty_q          <= ty_d;
      split_q       <= split_d;
      half_q        <= half_d;
      width_q       <= width_d;
      height_q      <= height_d;
      state_base_q  <= state_base_d;
      entry_addr_q  <= entry_addr_d;
      stream_q      <= stream_d;
      count_q       <= count_d;
      chunks_q      <= chunks_d;
      arrived_q     <= arrived_d;
      committed_q   <= committed_d;
      outstanding_q <= outstanding_d;
      dropped_q     <= dropped_d;
      stop_q        <= stop_d;
      restore_q     <= restore_d;
      resume_q      <= resume_d;
      next_rec_q    <= next_rec_d;
      state_idx_q   <= state_idx_d;
      start_state_q <= start_state_d;
      live_q        <= live_d;
      ending_q      <= ending_d;
      beat_q        <= beat_d;
      rsp_valid_q   <= rd_rsp_valid_i;
      rd_step_q     <= rd_step_d;
      p1_valid_q    <= p1_valid_d;
      p1_step_q     <= p1_step_d;
      p2_valid_q    <= p2_valid_d;
      p2_step_q     <= p2_step_d;
      wait_q        <= wait_d;
      pin_valid_q   <= pin_valid_d;
      pin_entry_q   <= pin_entry_d;
      fault_q       <= fault_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    rsp_q    <= rd_rsp_i;
    p2_rec_q <= p2_rec_d;
  end

  assign fault_o = fault_q;

  // ASSERTIONS
  `CHR_ASSERT_KNOWN(job_valid_known, job_valid_i)
  `CHR_ASSERT_KNOWN(rsp_valid_known, rd_rsp_valid_i)
  `CHR_ASSERT_KNOWN(prim_ready_known, prim_ready_i)
  `CHR_ASSERT(job_held, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `CHR_ASSERT(out_has_room, out_push_valid |-> out_push_ready)
  `CHR_ASSERT(req_has_room, req_push_valid |-> req_push_ready)
  `CHR_ASSERT(one_grant, $onehot0({state_grant, table_grant, stream_grant}))
  `CHR_ASSERT(stream_rsp_expected, stream_rsp |-> (outstanding_q[rsp_slot] != '0))
  `CHR_ASSERT(decode_active, p2_valid_q |-> act_on)
  `CHR_COVER(state_miss, miss)
  `CHR_COVER(state_hit, decode_now && (decode == DEC_STATE))
  `CHR_COVER(record_fault, decode_now && (decode == DEC_FAULT))
  `CHR_COVER(job_killed, end_now && killed_q[act])

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    `CHR_ASSERT(outstanding_bounded, outstanding_q[s] <= OutstandingWidth'(ChunksPerBuf))
    `CHR_ASSERT(arrived_in_count, open_q[s] && known_q[s] |-> arrived_q[s] <= step_t'(count_q[s]))
    `CHR_ASSERT(committed_arrived, committed_q[s] <= arrived_q[s])
  end

  `CHR_ASSERT(dropped_silent, dropped_q[act] |-> !(p2_valid_q || end_now))
  `CHR_ASSERT(live_matches, live_q == (open_q & known_q & ~dropped_q))
  for (genvar s = 0; s < NumSlots; s++) begin : g_ending_check
    `CHR_ASSERT(ending_matches, ending_q[s] == (killed_q[s] || err_q[s] || bad_q[s] ||
                (count_q[s] == '0) || stop_q[s]))
  end
  `CHR_ASSERT(cut_only_stopped, out_push_valid && out_push_data.cut |-> stop_q[act])
  `CHR_ASSERT(restore_no_rewind, out_push_valid && restore_q[act] && (out_push_data.kind == PRIM_TRI) |->
              (out_push_data.rec >= resume_q[act].rec))
  `CHR_COVER(job_dropped, preempt_valid_i && open_q[preempt_slot_i] &&
             !(raster_go_i && (raster_slot_i == preempt_slot_i)))
  `CHR_COVER(job_cut, out_push_valid && out_push_data.cut)
  `CHR_COVER(stop_trimmed, out_trim)
  `CHR_ASSERT(trim_one_job, out_trim |-> (out_head.slot == act) &&
              (out_q[out_second].slot == act) && (out_q[out_second].kind != PRIM_END))
  `CHR_COVER(restore_sent, out_push_valid && restore_q[act] && (out_push_data.kind == PRIM_TRI))

  // FETCH DONE
  // Sent from the handshake itself, so the next slot's feed starts a clock
  // sooner. Both operands come from flops in this unit and in setup's queue.
  assign fetch_done_o = prim_valid_o && prim_ready_i && (prim_o.kind == PRIM_END);
  assign fetch_done_slot_o = prim_o.slot;

endmodule
