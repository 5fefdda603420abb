// Tile table reader of the tile fetch: two lines per context and one entry per job.
module chr_tile_fetch_table
  import chr_pkg::*;
#(
    localparam int unsigned BeatsPerLine = LineBytes / AxiBeatBytes,
    localparam int unsigned BeatWidth    = $clog2(BeatsPerLine)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Jobs in grant order
    input  logic                    job_valid_i,
    output logic                    job_ready_o,
    input  slot_t                   job_slot_i,
    input  ctx_t                    job_ctx_i,
    input  addr_t                   job_entry_addr_i,  // TILE_TABLE + 8k
    input  logic  [           12:0] job_group_i,       // k / 8
    input  logic  [            7:0] job_tiles_x_i,
    input  logic  [            7:0] job_tiles_y_i,
    input  logic                    job_first_i,       // first tile of its pass
    input  logic  [   NumSlots-1:0] killed_i,
    input  logic  [NumContexts-1:0] inval_i,

    // Entry of the oldest job
    output logic         entry_valid_o,
    output slot_t        entry_slot_o,
    output logic         entry_skip_o,    // job was killed before its entry was read
    output logic         entry_err_o,
    output addr_t        entry_stream_o,
    output logic  [15:0] entry_count_o,

    // Line reads, granted in the clock they are wanted
    output logic        want_o,
    input  logic        grant_i,
    output mem_rd_req_t req_o,

    // Read data, one beat per clock
    input logic                    rsp_valid_i,
    input ctx_t                    rsp_ctx_i,
    input logic                    rsp_parity_i,
    input logic [   BeatWidth-1:0] rsp_beat_i,
    input logic [AxiDataWidth-1:0] rsp_data_i,
    input logic                    rsp_last_i,
    input logic                    rsp_err_i
);

  `include "chr_assert.svh"

  localparam int unsigned EntriesPerBeat = AxiBeatBytes / 8;
  localparam int unsigned EntrySelWidth = (EntriesPerBeat > 1) ? $clog2(EntriesPerBeat) : 1;
  localparam int unsigned NumLines = NumContexts * 2;
  localparam int unsigned RamDepth = NumLines * BeatsPerLine;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam logic [1:0] TagTable = 2'd0;

  typedef logic [AddrWidth-7:0] line_t;

  typedef struct packed {
    slot_t       slot;
    ctx_t        ctx;
    addr_t       entry_addr;
    logic [12:0] group;
    logic [7:0]  tiles_x;
    logic [7:0]  tiles_y;
    logic        first;
  } job_t;

  typedef struct packed {
    slot_t      slot;
    ctx_t       ctx;
    logic [2:0] entry;  // entry within its line
    logic       first;
  } head_t;

  typedef enum logic [2:0] {
    TAB_IDLE,
    TAB_READ,
    TAB_ENTRY,
    TAB_PREFETCH
  } tab_state_e;

  // JOB QUEUE
  logic queue_valid;
  job_t queue_head;
  job_t job_in;
  logic head_load;

  assign job_in.slot = job_slot_i;
  assign job_in.ctx = job_ctx_i;
  assign job_in.entry_addr = job_entry_addr_i;
  assign job_in.group = job_group_i;
  assign job_in.tiles_x = job_tiles_x_i;
  assign job_in.tiles_y = job_tiles_y_i;
  assign job_in.first = job_first_i;

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(job_t)),
      .Depth(NumSlots)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_valid_i),
      .push_ready_o(job_ready_o),
      .push_data_i (job_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (head_load),
      .pop_data_o  (queue_head),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HEAD JOB
  // The oldest job is moved into flops, with its line and the next line formed
  // there, so that the queue's read mux and the line increment stay out of the
  // line compares and the request grant.
  logic head_valid_q;
  logic head_done;
  head_t head;
  line_t head_line;
  line_t next_line;
  logic head_more;  // the next line holds entries of the pass
  logic [15:0] queue_next_tile;
  logic [15:0] queue_tiles;

  assign queue_next_tile = {queue_head.group, 3'b111} + 1'b1;
  assign queue_tiles = 16'(queue_head.tiles_x) * 16'(queue_head.tiles_y);
  assign head_load = queue_valid && !head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (head_done) begin
      head_valid_q <= 1'b0;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head.slot  <= queue_head.slot;
      head.ctx   <= queue_head.ctx;
      head.entry <= queue_head.entry_addr[5:3];
      head.first <= queue_head.first;
      head_line  <= queue_head.entry_addr[AddrWidth-1:6];
      next_line  <= queue_head.entry_addr[AddrWidth-1:6] + 1'b1;
      head_more  <= queue_next_tile < queue_tiles;
    end
  end

  // LINES
  logic [NumContexts-1:0][1:0] valid_d;
  logic [NumContexts-1:0][1:0] valid_q;
  logic [NumContexts-1:0][1:0] pending_d;
  logic [NumContexts-1:0][1:0] pending_q;
  logic [NumContexts-1:0][1:0] stale_d;
  logic [NumContexts-1:0][1:0] stale_q;
  logic [NumContexts-1:0][1:0] err_d;
  logic [NumContexts-1:0][1:0] err_q;
  line_t [NumContexts-1:0][1:0] addr_d;
  line_t [NumContexts-1:0][1:0] addr_q;

  tab_state_e state_d;
  tab_state_e state_q;
  logic forgot_d;  // the head job's first-of-pass flush is done
  logic forgot_q;
  logic [AxiDataWidth-1:0] beat_d;
  logic [AxiDataWidth-1:0] beat_q;

  logic head_parity;
  logic head_present;
  logic head_pending;
  logic next_present;
  logic next_busy;
  logic fill_line;  // want the head job's line
  logic fill_next;  // want the line after it
  logic forget;

  assign head_parity = head_line[0];

  assign head_present = valid_q[head.ctx][head_parity] &&
      (addr_q[head.ctx][head_parity] == head_line);
  assign head_pending = pending_q[head.ctx][head_parity];
  assign next_present = (valid_q[head.ctx][!head_parity] || pending_q[head.ctx][!head_parity]) &&
      !stale_q[head.ctx][!head_parity] && (addr_q[head.ctx][!head_parity] == next_line);
  assign next_busy = pending_q[head.ctx][!head_parity];

  assign forget = (state_q == TAB_IDLE) && head_valid_q && !killed_i[head.slot] && head.first &&
      !forgot_q;
  assign fill_line = (state_q == TAB_IDLE) && head_valid_q && !killed_i[head.slot] && !forget &&
      !head_present && !head_pending;
  assign fill_next = (state_q == TAB_PREFETCH) && head_more && !next_present && !next_busy;
  assign want_o = fill_line || fill_next;

  always_comb begin
    req_o.ctx  = head.ctx;
    req_o.addr = {fill_next ? next_line : head_line, 6'b0};
    req_o.len  = MemLenWidth'(BeatsPerLine - 1);
    req_o.tag  = {TagTable, (MemTagWidth - 3)'(0), fill_next ? !head_parity : head_parity};
    req_o.exempt = 1'b0;
  end

  // LINE RAM
  logic ram_read;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [AxiDataWidth-1:0] ram_rdata;
  logic [2:0] head_slot_in_line;

  assign head_slot_in_line = head.entry;
  assign ram_read = (state_q == TAB_IDLE) && head_valid_q && !killed_i[head.slot] && !forget &&
      head_present;

  assign ram_raddr = {
    head.ctx, head_parity, BeatWidth'(head_slot_in_line >> $clog2(EntriesPerBeat))
  };
  assign ram_waddr = {rsp_ctx_i, rsp_parity_i, rsp_beat_i};

  chr_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(RamDepth)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (rsp_valid_i),
      .waddr_i(ram_waddr),
      .wdata_i(rsp_data_i)
  );

  // SEQUENCE
  logic [EntrySelWidth-1:0] entry_sel;
  logic [47:0] entry;  // bits 63:48 are reserved

  assign entry_sel = EntrySelWidth'(head_slot_in_line);
  assign entry = beat_q[64*entry_sel+:48];

  always_comb begin
    state_d = state_q;
    forgot_d = forgot_q;
    beat_d = beat_q;
    head_done = 1'b0;
    entry_valid_o = 1'b0;
    entry_skip_o = 1'b0;
    unique case (state_q)
      TAB_IDLE: begin
        if (head_valid_q && killed_i[head.slot]) begin
          head_done = 1'b1;
          entry_valid_o = 1'b1;
          entry_skip_o = 1'b1;
          forgot_d = 1'b0;
        end else if (forget) begin
          forgot_d = 1'b1;
        end else if (ram_read) begin
          state_d = TAB_READ;
        end
      end
      TAB_READ: begin
        beat_d  = ram_rdata;
        state_d = TAB_ENTRY;
      end
      TAB_ENTRY: begin
        entry_valid_o = 1'b1;
        state_d = TAB_PREFETCH;
      end
      default: begin
        if (!fill_next || grant_i) begin
          head_done = 1'b1;
          forgot_d  = 1'b0;
          state_d   = TAB_IDLE;
        end
      end
    endcase
  end

  assign entry_slot_o = head.slot;
  assign entry_err_o = err_q[head.ctx][head_parity];
  assign entry_stream_o = entry[31:0];
  assign entry_count_o = entry[47:32];

  always_comb begin
    valid_d = valid_q;
    pending_d = pending_q;
    stale_d = stale_q;
    err_d = err_q;
    addr_d = addr_q;

    if (rsp_valid_i) begin
      if (rsp_err_i) begin
        err_d[rsp_ctx_i][rsp_parity_i] = 1'b1;
      end
      if (rsp_last_i) begin
        pending_d[rsp_ctx_i][rsp_parity_i] = 1'b0;
        valid_d[rsp_ctx_i][rsp_parity_i]   = !stale_q[rsp_ctx_i][rsp_parity_i];
        stale_d[rsp_ctx_i][rsp_parity_i]   = 1'b0;
      end
    end

    for (int c = 0; c < NumContexts; c++) begin
      if (inval_i[c] || (forget && (head.ctx == ctx_t'(c)))) begin
        for (int p = 0; p < 2; p++) begin
          valid_d[c][p] = 1'b0;
          if (pending_q[c][p]) begin
            stale_d[c][p] = 1'b1;
          end
        end
      end
    end

    if (want_o && grant_i) begin
      if (fill_next) begin
        pending_d[head.ctx][!head_parity] = 1'b1;
        valid_d[head.ctx][!head_parity] = 1'b0;
        stale_d[head.ctx][!head_parity] = 1'b0;
        err_d[head.ctx][!head_parity] = 1'b0;
        addr_d[head.ctx][!head_parity] = next_line;
      end else begin
        pending_d[head.ctx][head_parity] = 1'b1;
        valid_d[head.ctx][head_parity] = 1'b0;
        stale_d[head.ctx][head_parity] = 1'b0;
        err_d[head.ctx][head_parity] = 1'b0;
        addr_d[head.ctx][head_parity] = head_line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      pending_q <= '0;
      stale_q   <= '0;
      err_q     <= '0;
      addr_q    <= '0;
      state_q   <= TAB_IDLE;
      forgot_q  <= 1'b0;
    end else begin
      valid_q   <= valid_d;
      pending_q <= pending_d;
      stale_q   <= stale_d;
      err_q     <= err_d;
      addr_q    <= addr_d;
      state_q   <= state_d;
      forgot_q  <= forgot_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    beat_q <= beat_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(fill_is_pending, rsp_valid_i |-> pending_q[rsp_ctx_i][rsp_parity_i])
  `CHR_ASSERT(grant_wanted, grant_i |-> want_o)
  `CHR_ASSERT(no_valid_pending, (valid_q & pending_q) == '0)
  `CHR_ASSERT_KNOWN(state_known, state_q)
  `CHR_COVER(prefetched, fill_next && grant_i)
  `CHR_COVER(entry_on_chip, (state_q == TAB_IDLE) && head_valid_q && head_present && !forget)

endmodule
