// Types shared by the units of the memory port.
package chr_mem_port_pkg;

  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned BeatShift = $clog2(chr_pkg::AxiBeatBytes);
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageBeats = (1 << PageShift) / chr_pkg::AxiBeatBytes;
  localparam int unsigned BeatsWidth = chr_pkg::MemLenWidth + 1;  // 1 to 256 beats
  localparam int unsigned MaxBursts = (PageBeats + (1 << chr_pkg::MemLenWidth) - 2) / PageBeats + 1;

  // Regulator buckets count 1/256 byte, signed, from -65,536 bytes to REG_BURST.
  localparam int unsigned BucketWidth = 27;
  localparam int unsigned CostShift = BeatShift + 8;  // beats to 1/256 byte
  localparam int unsigned BucketBeatsWidth = BucketWidth - CostShift;
  localparam int unsigned BurstBeatsWidth = 16 - BeatShift;

  localparam int unsigned RdClientWidth = (chr_pkg::NumRdClients > 1) ?
      $clog2(chr_pkg::NumRdClients) : 1;
  localparam int unsigned WrClientWidth = (chr_pkg::NumWrClients > 1) ?
      $clog2(chr_pkg::NumWrClients) : 1;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [BeatsWidth-1:0] beats_t;

  // One AXI burst of a client request, after the window check and the 4 KiB split.
  typedef struct packed {
    chr_pkg::ctx_t                   ctx;
    chr_pkg::addr_t                  addr;
    logic [chr_pkg::MemLenWidth-1:0] len;       // beats minus one
    logic [chr_pkg::MemTagWidth-1:0] tag;
    logic                            last;      // last burst of the request
    logic                            internal;  // failed the window check, answered here
    logic                            exempt;    // issued without tokens
  } mem_burst_t;

  typedef struct packed {
    chr_pkg::ctx_t                   id;
    chr_pkg::addr_t                  addr;
    logic [chr_pkg::MemLenWidth-1:0] len;
  } axi_addr_t;

  // READ PATH
  typedef struct packed {
    logic [RdClientWidth-1:0]        client;
    logic [chr_pkg::MemTagWidth-1:0] tag;
    logic [chr_pkg::MemLenWidth-1:0] len;       // beats minus one
    logic                            last;      // last burst of the request
    logic                            internal;  // answered here with zero data
    chr_pkg::addr_t                  addr;
  } rd_route_t;

  typedef struct packed {
    chr_pkg::ctx_t                    id;
    logic [chr_pkg::AxiDataWidth-1:0] data;
    logic                             err;
    logic                             last;
  } rd_beat_t;

  // WRITE PATH
  typedef struct packed {
    logic [WrClientWidth-1:0] client;
    logic                     last;
    logic                     internal;  // data dropped, answered here
    chr_pkg::addr_t           addr;
  } wr_route_t;

  // A write burst whose data leaves on W in AW order, or is dropped
  typedef struct packed {
    logic [WrClientWidth-1:0]        client;
    chr_pkg::ctx_t                   ctx;
    logic [chr_pkg::MemLenWidth-1:0] len;
    logic                            drop;
  } wr_send_t;

  // A write request whose data the client still has to deliver
  typedef struct packed {
    chr_pkg::ctx_t                   ctx;
    logic [chr_pkg::MemLenWidth-1:0] len;
  } wr_expect_t;

  typedef struct packed {
    logic [chr_pkg::AxiDataWidth-1:0] data;
    logic [chr_pkg::AxiStrbWidth-1:0] strb;
  } wr_beat_t;

  typedef struct packed {
    logic [chr_pkg::AxiDataWidth-1:0] data;
    logic [chr_pkg::AxiStrbWidth-1:0] strb;
    logic                             last;
  } wr_out_t;

  typedef struct packed {
    chr_pkg::ctx_t id;
    logic          err;
  } wr_bresp_t;

  // Burst issued for one context, to be charged to its bucket
  typedef struct packed {
    logic                            valid;
    logic [chr_pkg::MemLenWidth-1:0] len;
  } mem_charge_t;

  // Regulator state of one context as the arbiters see it
  typedef struct packed {
    logic                               on;       // REG_RATE is not zero
    logic                               blocked;  // both directions charged a clock ago
    beats_t                             pending;  // beats charged a clock ago, not yet in beats
    logic                               turn_wr;  // writes go first on a tie with reads
    logic                               full;
    logic signed [BucketBeatsWidth-1:0] beats;    // whole beats in the bucket, rounded down
    logic [BurstBeatsWidth-1:0]         burst_beats;
  } bucket_state_t;

  // These helpers read a few fields of their arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  // The bucket holds the cost after the pending charge, or it is full and
  // smaller than the cost. The pending charge is taken here as a third
  // operand of the compare, so a burst can follow the last one in the next
  // clock.
  function automatic logic bucket_allows(input bucket_state_t state,
                                         input logic [chr_pkg::MemLenWidth-1:0] len);
    logic [BucketBeatsWidth+1:0] left;  // beats - pending - (len + 1)
    logic holds;
    logic oversize;
    left = {{2{state.beats[BucketBeatsWidth-1]}}, state.beats} -
        (BucketBeatsWidth+2)'(state.pending) - (BucketBeatsWidth+2)'(len) - 1'b1;
    holds = !left[BucketBeatsWidth+1];
    oversize = state.full && (state.pending == '0) &&
        (BurstBeatsWidth'(state.burst_beats) <= BurstBeatsWidth'(len));
    return holds || oversize;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
