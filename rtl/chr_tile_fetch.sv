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

    // Suspended job of a slot, fed again from its resume point
    input  logic    resume_valid_i,
    output logic    resume_ready_o,
    input  slot_t   resume_slot_i,
    input  resume_t resume_i,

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
    input  logic [NumContexts-1:0] rd_room_i,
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
  localparam int unsigned RecReadBits = 13 * 32;  // type word and three vertices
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
  localparam int unsigned StateEntries = 8;
  localparam int unsigned StateEntryWidth = $clog2(StateEntries);
  localparam logic [1:0] TagTable = 2'd0;
  localparam logic [1:0] TagStream = 2'd1;
  localparam logic [1:0] TagState = 2'd2;
  localparam logic [3:0] RecState = 4'd2;

  typedef logic [AddrWidth-7:0] line_t;
  typedef logic [StepWidth-1:0] step_t;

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
  line_t [NumSlots-1:0] state_base_d;
  line_t [NumSlots-1:0] state_base_q;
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
  logic [NumSlots-1:0][15:0] next_rec_d;  // first record not sent
  logic [NumSlots-1:0][15:0] next_rec_q;
  logic [NumSlots-1:0][7:0] state_idx_d;  // state index in force
  logic [NumSlots-1:0][7:0] state_idx_q;

  // Flags of each slot's job formed a clock ahead for the engine, whose
  // decode path starts at the fed slot's number.
  logic [NumSlots-1:0] live_d;  // open, entry read and not dropped
  logic [NumSlots-1:0] live_q;
  logic [NumSlots-1:0] ending_d;  // the job ends with its next PRIM_END
  logic [NumSlots-1:0] ending_q;

  logic job_take;
  logic table_job_ready;
  logic [15:0] job_tile;
  addr_t job_entry_addr;

  assign job_ready_o = !open_q[job_i.slot] && (outstanding_q[job_i.slot] == '0) && table_job_ready;
  assign job_take = job_valid_i && job_ready_o;
  assign job_tile = job_i.index;
  assign job_entry_addr = job_i.pass.tile_table + {13'b0, job_tile, 3'b0};

  // A suspended job keeps its table entry and pass, and reopens once its
  // stream reads have returned.
  logic resume_take;

  assign resume_ready_o = !open_q[resume_slot_i] && (outstanding_q[resume_slot_i] == '0) &&
      !(job_valid_i && (job_i.slot == resume_slot_i));
  assign resume_take = resume_valid_i && resume_ready_o;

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
      .job_entry_addr_i(job_entry_addr),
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

  assign act = raster_slot_i;
  assign act_on = raster_go_i && live_q[act];
  assign act_ctx = ctx_q[act];
  assign act_end = ending_q[act] || halt_q[act_ctx];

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
  logic pin_valid;
  logic [StateEntryWidth-1:0] pin_entry;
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
      .pin_valid_i   (pin_valid),
      .pin_entry_i   (pin_entry),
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
  assign buf_raddr = {act, rec_slot};

  // Only the words of a record that the engine decodes are kept, so a bank past them holds
  // part of a beat or none.
  for (genvar bank = 0; bank < BeatsPerRec; bank++) begin : g_bank
    localparam int unsigned Low = bank * AxiDataWidth;

    if (Low < RecReadBits) begin : g_kept
      localparam int unsigned Kept = ((RecReadBits - Low) < AxiDataWidth) ? (RecReadBits - Low) :
          AxiDataWidth;

      chr_ram_1r1w #(
          .Width(Kept),
          .Depth(BufDepth)
      ) u_buffer (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (buf_read),
          .raddr_i(buf_raddr),
          .rdata_o(buf_rdata[Low+:Kept]),
          .we_i   (stream_write && (rsp_bank == BankWidth'(bank))),
          .waddr_i(buf_waddr),
          .wdata_i(rsp_q.data[Kept-1:0])
      );

      if (Kept < AxiDataWidth) begin : g_unread
        assign buf_rdata[Low+Kept+:AxiDataWidth-Kept] = '0;
      end
    end else begin : g_unread
      assign buf_rdata[Low+:AxiDataWidth] = '0;
    end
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
    end else if (resume_take) begin
      hint_valid = 1'b1;
      hint_ctx   = ctx_q[resume_slot_i];
      hint_pass  = pass_q[resume_slot_i];
      hint_base  = state_base_q[resume_slot_i];
      hint_idx   = resume_i.state;
    end else if (stream_write && (rsp_bank == '0) && (rsp_q.data[3:0] == RecState)) begin
      hint_valid = 1'b1;
    end
  end

  // RECORD ENGINE
  logic close;
  logic commit_valid;
  step_t commit_step;
  logic state_valid;
  logic trim_valid;
  slot_t trim_slot;
  logic [15:0] trim_rec;
  logic [7:0] trim_state_idx;
  logic stop_now;  // the fed job is stopped

  assign stop_now = preempt_valid_i && open_q[preempt_slot_i] && raster_go_i &&
      (raster_slot_i == preempt_slot_i);

  chr_tile_fetch_record #(
      .StepWidth   (StepWidth),
      .RecIdxWidth (RecIdxWidth),
      .StateEntries(StateEntries)
  ) u_record (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_take),
      .job_i           (job_i),
      .job_entry_addr_i(job_entry_addr),
      .resume_valid_i  (resume_take),
      .resume_slot_i   (resume_slot_i),
      .resume_i        (resume_i),
      .act_i           (act),
      .act_on_i        (act_on),
      .act_end_i       (act_end),
      .act_ctx_i       (act_ctx),
      .act_halt_i      (halt_q[act_ctx]),
      .act_dropped_i   (dropped_q[act]),
      .act_killed_i    (killed_q[act]),
      .act_err_i       (err_q[act]),
      .act_bad_i       (bad_q[act]),
      .act_stop_i      (stop_q[act]),
      .act_stream_i    (stream_q[act]),
      .act_state_base_i(state_base_q[act]),
      .act_count_i     (count_q[act]),
      .act_arrived_i   (arrived_q[act]),
      .act_next_rec_i  (next_rec_q[act]),
      .act_state_idx_i (state_idx_q[act]),
      .stop_i          (stop_now),
      .buf_read_o      (buf_read),
      .buf_rec_o       (rec_slot),
      .buf_rdata_i     (buf_rdata),
      .look_idx_o      (look_idx),
      .look_hit_i      (look_hit),
      .look_pending_i  (look_pending),
      .look_entry_i    (look_entry),
      .look_bad_i      (look_bad),
      .look_err_i      (look_err),
      .look_state_i    (look_state),
      .miss_alloc_o    (miss_alloc),
      .miss_done_i     (miss_done),
      .miss_entry_i    (miss_entry),
      .pin_valid_o     (pin_valid),
      .pin_entry_o     (pin_entry),
      .fill_done_i     (fill_done),
      .close_o         (close),
      .commit_valid_o  (commit_valid),
      .commit_step_o   (commit_step),
      .state_valid_o   (state_valid),
      .trim_valid_o    (trim_valid),
      .trim_slot_o     (trim_slot),
      .trim_rec_o      (trim_rec),
      .trim_state_idx_o(trim_state_idx),
      .prim_valid_o    (prim_valid_o),
      .prim_ready_i    (prim_ready_i),
      .prim_o          (prim_o),
      .fault_o         (fault_o)
  );

  // READ REQUESTS
  logic [NumSlots-1:0] stream_grant;

  chr_tile_fetch_req #(
      .RecsPerChunk(RecsPerChunk),
      .ChunksPerBuf(ChunksPerBuf),
      .ChunkWidth  (ChunkWidth),
      .StepWidth   (StepWidth)
  ) u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_q),
      .act_i         (act),
      .open_i        (open_q),
      .known_i       (known_q),
      .killed_i      (killed_q),
      .err_i         (err_q),
      .bad_i         (bad_q),
      .ctx_i         (ctx_q),
      .stream_i      (stream_q),
      .count_i       (count_q),
      .chunks_i      (chunks_q),
      .committed_i   (committed_q),
      .state_want_i  (state_want),
      .state_req_i   (state_req),
      .state_grant_o (state_grant),
      .table_want_i  (table_want),
      .table_req_i   (table_req),
      .table_grant_o (table_grant),
      .stream_grant_o(stream_grant),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_room_i     (rd_room_i)
  );

  // JOB STATE
  always_comb begin
    open_d = open_q;
    pass_d = pass_q;
    known_d = known_q;
    killed_d = killed_q;
    err_d = err_q;
    bad_d = bad_q;
    ctx_d = ctx_q;
    state_base_d = state_base_q;
    stream_d = stream_q;
    count_d = count_q;
    chunks_d = chunks_q;
    arrived_d = arrived_q;
    committed_d = committed_q;
    outstanding_d = outstanding_q;
    dropped_d = dropped_q;
    stop_d = stop_q;
    next_rec_d = next_rec_q;
    state_idx_d = state_idx_q;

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
    if (commit_valid) begin
      committed_d[act] = commit_step;
      next_rec_d[act]  = commit_step[15:0];
    end
    if (state_valid) begin
      state_idx_d[act] = look_idx;
    end
    if (trim_valid) begin
      next_rec_d[trim_slot]  = trim_rec;
      state_idx_d[trim_slot] = trim_state_idx;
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
      state_base_d[job_i.slot] = job_i.pass.state_base[AddrWidth-1:6];
      count_d[job_i.slot] = '0;
      chunks_d[job_i.slot] = '0;
      arrived_d[job_i.slot] = '0;
      committed_d[job_i.slot] = '0;
      dropped_d[job_i.slot] = 1'b0;
      stop_d[job_i.slot] = 1'b0;
      next_rec_d[job_i.slot] = '0;
      state_idx_d[job_i.slot] = '0;

      // A restore reads its stream from the chunk of the resume record on.
      if (job_i.restore) begin
        chunks_d[job_i.slot] = ChunkWidth'(job_i.resume.rec >> ChunkShift);
        arrived_d[job_i.slot] = step_t'({job_i.resume.rec[15:ChunkShift], {ChunkShift{1'b0}}});
        committed_d[job_i.slot] = arrived_d[job_i.slot];
        next_rec_d[job_i.slot] = job_i.resume.rec;
        state_idx_d[job_i.slot] = job_i.resume.state;
      end
    end

    // Suspended job
    if (resume_take) begin
      open_d[resume_slot_i] = 1'b1;
      killed_d[resume_slot_i] = 1'b0;
      dropped_d[resume_slot_i] = 1'b0;
      stop_d[resume_slot_i] = 1'b0;
      chunks_d[resume_slot_i] = ChunkWidth'(resume_i.rec >> ChunkShift);
      arrived_d[resume_slot_i] = step_t'({resume_i.rec[15:ChunkShift], {ChunkShift{1'b0}}});
      committed_d[resume_slot_i] = arrived_d[resume_slot_i];
      next_rec_d[resume_slot_i] = resume_i.rec;
      state_idx_d[resume_slot_i] = resume_i.state;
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
      state_base_q  <= '0;
      stream_q      <= '0;
      count_q       <= '0;
      chunks_q      <= '0;
      arrived_q     <= '0;
      committed_q   <= '0;
      outstanding_q <= '0;
      dropped_q     <= '0;
      stop_q        <= '0;
      next_rec_q    <= '0;
      state_idx_q   <= '0;
      live_q        <= '0;
      ending_q      <= '1;
      beat_q        <= '0;
      rsp_valid_q   <= 1'b0;
    end else begin
      open_q        <= open_d;
      pass_q        <= pass_d;
      pass_par_q    <= pass_par_d;
      known_q       <= known_d;
      killed_q      <= killed_d;
      err_q         <= err_d;
      bad_q         <= bad_d;
      ctx_q         <= ctx_d;
      state_base_q  <= state_base_d;
      stream_q      <= stream_d;
      count_q       <= count_d;
      chunks_q      <= chunks_d;
      arrived_q     <= arrived_d;
      committed_q   <= committed_d;
      outstanding_q <= outstanding_d;
      dropped_q     <= dropped_d;
      stop_q        <= stop_d;
      next_rec_q    <= next_rec_d;
      state_idx_q   <= state_idx_d;
      live_q        <= live_d;
      ending_q      <= ending_d;
      beat_q        <= beat_d;
      rsp_valid_q   <= rd_rsp_valid_i;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    rsp_q    <= rd_rsp_i;
  end

  // ASSERTIONS
  `CHR_ASSERT_KNOWN(job_valid_known, job_valid_i)
  `CHR_ASSERT_KNOWN(rsp_valid_known, rd_rsp_valid_i)
  `CHR_ASSERT(job_held, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `CHR_ASSERT(resume_known_entry, resume_take |-> known_q[resume_slot_i])
  `CHR_ASSERT(stream_rsp_expected, stream_rsp |-> (outstanding_q[rsp_slot] != '0))

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    `CHR_ASSERT(outstanding_bounded, outstanding_q[s] <= OutstandingWidth'(ChunksPerBuf))
    `CHR_ASSERT(arrived_in_count, open_q[s] && known_q[s] |-> arrived_q[s] <= step_t'(count_q[s]))
    `CHR_ASSERT(committed_arrived, committed_q[s] <= arrived_q[s])
  end

  `CHR_ASSERT(live_matches, live_q == (open_q & known_q & ~dropped_q))
  for (genvar s = 0; s < NumSlots; s++) begin : g_ending_check
    `CHR_ASSERT(ending_matches, ending_q[s] == (killed_q[s] || err_q[s] || bad_q[s] ||
                (count_q[s] == '0) || stop_q[s]))
  end
  `CHR_COVER(job_dropped, preempt_valid_i && open_q[preempt_slot_i] &&
             !(raster_go_i && (raster_slot_i == preempt_slot_i)))

  // FETCH DONE
  // Sent from the handshake itself, so the next slot's feed starts a clock
  // sooner. Both operands come from flops in this unit and in setup's queue.
  assign fetch_done_o = prim_valid_o && prim_ready_i && (prim_o.kind == PRIM_END);
  assign fetch_done_slot_o = prim_o.slot;

endmodule
