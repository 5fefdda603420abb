// Read requests of the tile fetch: stream chunks, table lines and state records.
module chr_tile_fetch_req
  import chr_pkg::*;
#(
    parameter  int unsigned RecsPerChunk  = 8,
    parameter  int unsigned ChunksPerBuf  = 16,
    parameter  int unsigned ChunkWidth    = 15,
    parameter  int unsigned StepWidth     = 17,
    localparam int unsigned BeatsPerRec   = LineBytes / AxiBeatBytes,
    localparam int unsigned ChunkShift    = $clog2(RecsPerChunk),
    localparam int unsigned ChunkIdxWidth = $clog2(ChunksPerBuf)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NumContexts-1:0] halt_i,

    // Jobs per slot
    input slot_t                                act_i,       // slot in RASTER
    input logic  [NumSlots-1:0]                 open_i,
    input logic  [NumSlots-1:0]                 known_i,     // table entry read
    input logic  [NumSlots-1:0]                 killed_i,
    input logic  [NumSlots-1:0]                 err_i,
    input logic  [NumSlots-1:0]                 bad_i,
    input ctx_t  [NumSlots-1:0]                 ctx_i,
    input logic  [NumSlots-1:0][ AddrWidth-7:0] stream_i,    // stream address / 64
    input logic  [NumSlots-1:0][          15:0] count_i,
    input logic  [NumSlots-1:0][ChunkWidth-1:0] chunks_i,    // stream reads issued
    input logic  [NumSlots-1:0][ StepWidth-1:0] committed_i, // records sent on

    // Requests of the state cache and the table reader
    input  logic                       state_want_i,
    input  mem_rd_req_t                state_req_i,
    output logic                       state_grant_o,
    input  logic                       table_want_i,
    input  mem_rd_req_t                table_req_i,
    output logic                       table_grant_o,
    output logic        [NumSlots-1:0] stream_grant_o,

    // RdFetch client
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_ready_i,
    output mem_rd_req_t            rd_req_o,
    input  logic [NumContexts-1:0] rd_room_i
);

  `include "chr_assert.svh"

  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned ReqDepth = 3;
  localparam logic [1:0] TagStream = 2'd1;

  typedef logic [AddrWidth-7:0] line_t;

  // STREAM REQUESTS
  logic [NumSlots-1:0] stream_want;
  mem_rd_req_t [NumSlots-1:0] stream_req;
  logic [NumContexts-1:0] req_room;
  logic [NumSlots-1:0] stream_room;
  logic state_room;
  logic table_room;
  logic req_push_valid;
  mem_rd_req_t req_push_data;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [ChunkWidth-1:0] total;
      logic [15:0] left;
      logic [ChunkShift:0] recs;
      total = ChunkWidth'(({1'b0, count_i[s]} + 17'(RecsPerChunk - 1)) >> ChunkShift);
      left = count_i[s] - 16'({chunks_i[s], {ChunkShift{1'b0}}});
      recs = (left >= 16'(RecsPerChunk)) ? (ChunkShift + 1)'(RecsPerChunk) : left[ChunkShift:0];
      stream_want[s] = open_i[s] && known_i[s] && !killed_i[s] && !halt_i[ctx_i[s]] &&
          !err_i[s] && !bad_i[s] && (chunks_i[s] < total) &&
          (16'(chunks_i[s]) < 16'(committed_i[s] >> ChunkShift) + 16'(ChunksPerBuf));
      stream_req[s].ctx = ctx_i[s];
      stream_req[s].addr = {stream_i[s] + line_t'({chunks_i[s], {ChunkShift{1'b0}}}), 6'b0};
      stream_req[s].len = MemLenWidth'(recs) * MemLenWidth'(BeatsPerRec) - 1'b1;
      stream_req[s].exempt = 1'b0;
      stream_req[s].tag = {
        TagStream,
        (MemTagWidth - 2 - SlotWidth - ChunkIdxWidth)'(0),
        slot_t'(s),
        chunks_i[s][ChunkIdxWidth-1:0]
      };
    end
  end

  // CHOICE
  // Fixed priority: state records, table lines, then the stream of the slot
  // in RASTER ahead of the other. A job waiting for RASTER fills its whole buffer,
  // because a tile's first records last fewer clocks than one memory latency.
  // Responses of one context return in request order, so a refill issued
  // after those reads still waits for them. A request whose context's queue
  // is full is passed over, so that it holds no other context's requests.
  assign state_room = req_room[state_req_i.ctx];
  assign table_room = req_room[table_req_i.ctx];

  for (genvar s = 0; s < NumSlots; s++) begin : g_stream_room
    assign stream_room[s] = stream_want[s] && req_room[stream_req[s].ctx];
  end

  always_comb begin
    state_grant_o  = 1'b0;
    table_grant_o  = 1'b0;
    stream_grant_o = '0;
    req_push_valid = 1'b0;
    req_push_data  = stream_req[act_i];
    if (state_want_i && state_room) begin
      state_grant_o  = 1'b1;
      req_push_valid = 1'b1;
      req_push_data  = state_req_i;
    end else if (table_want_i && table_room) begin
      table_grant_o  = 1'b1;
      req_push_valid = 1'b1;
      req_push_data  = table_req_i;
    end else if (stream_room[act_i]) begin
      stream_grant_o[act_i] = 1'b1;
      req_push_valid = 1'b1;
      req_push_data = stream_req[act_i];
    end else begin
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (stream_room[s]) begin
          stream_grant_o = '0;
          stream_grant_o[s] = 1'b1;
          req_push_valid = 1'b1;
          req_push_data = stream_req[s];
        end
      end
    end
  end

  // REQUEST QUEUES
  chr_mem_port_rd_queue #(
      .Depth(ReqDepth)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (req_push_valid),
      .push_i        (req_push_data),
      .room_o        (req_room),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_room_i     (rd_room_i)
  );

  // ASSERTIONS
  `CHR_ASSERT(req_has_room, req_push_valid |-> req_room[req_push_data.ctx])
  `CHR_ASSERT(one_grant, $onehot0({state_grant_o, table_grant_o, stream_grant_o}))

endmodule
