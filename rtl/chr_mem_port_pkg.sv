// Types shared by the units of the memory port.
package chr_mem_port_pkg;

  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned BeatShift = $clog2(chr_pkg::AxiBeatBytes);
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageBeats = (1 << PageShift) / chr_pkg::AxiBeatBytes;
  localparam int unsigned BeatsWidth = chr_pkg::MemLenWidth + 1;  // 1 to 256 beats
  localparam int unsigned MaxReqBeats = PageBeats;  // requests are at most 4 KiB
  localparam int unsigned MaxBursts = 2;  // bursts of a request of at most 4 KiB

  // The tile buffer's load client holds a longest burst beyond 256 clocks of
  // read latency, so that a restore streams at about one beat per clock. Its
  // many short color reads are held to LoadBursts bursts in flight instead,
  // as many as a 4 KiB buffer lets through, so that they do not stand in the
  // memory's queue ahead of other contexts' reads.
  localparam int unsigned LoadLatency = 256;
  localparam int unsigned LoadBeats = LoadLatency + PageBeats;
  localparam int unsigned LoadBursts = 32;

  // Regulator buckets count 1/256 byte, signed, from -65,536 bytes to REG_BURST.
  localparam int unsigned BucketWidth = 27;
  localparam int unsigned CostShift = BeatShift + 8;  // beats to 1/256 byte
  localparam int unsigned BucketBeatsWidth = BucketWidth - CostShift;
  localparam int unsigned BurstBeatsWidth = 16 - BeatShift;
  localparam int unsigned LeftWidth = BeatsWidth + 2;  // token compare, signed
  localparam int unsigned SignWidth = LeftWidth - chr_pkg::MemLenWidth;

  localparam int unsigned RdClientWidth = (chr_pkg::NumRdClients > 1) ?
      $clog2(chr_pkg::NumRdClients) : 1;
  localparam int unsigned WrClientWidth = (chr_pkg::NumWrClients > 1) ?
      $clog2(chr_pkg::NumWrClients) : 1;

  /* verilator lint_on UNUSEDPARAM */

  // One AXI burst of a client request, after the window check and the 4 KiB split.
  typedef logic [chr_pkg::MemLenWidth-1:0] len_t;  // beats minus one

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
    logic [chr_pkg::NumContexts-1:0]  hit;   // id, one-hot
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
    logic                               on;           // REG_RATE is not zero
    logic                               blocked;      // both directions charged a clock ago
    logic                               charged;      // a burst was charged a clock ago
    len_t                               charged_len;  // its beats minus one, not yet in beats
    logic                               turn_wr;      // writes go first on a tie with reads
    logic                               full;
    logic signed [BucketBeatsWidth-1:0] beats;        // whole beats in the bucket, rounded down
    logic [BurstBeatsWidth-1:0]         burst_beats;
  } bucket_state_t;

  // Sign of a + b + c. The three are reduced to two by a carry-save stage,
  // and the carry into the sign bit comes from a prefix tree. Written out
  // this way because synthesis builds a ripple adder from a + b + c.
  function automatic logic sum_negative(input logic [LeftWidth-1:0] a,
                                        input logic [LeftWidth-1:0] b,
                                        input logic [LeftWidth-1:0] c);
    logic [LeftWidth-1:0] sum;
    logic [LeftWidth-1:0] carry;
    logic [LeftWidth-2:0] generate_bits;
    logic [LeftWidth-2:0] propagate_bits;
    logic [LeftWidth-2:0] generate_next;
    logic [LeftWidth-2:0] propagate_next;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    generate_bits = sum[LeftWidth-2:0] & carry[LeftWidth-2:0];
    propagate_bits = sum[LeftWidth-2:0] | carry[LeftWidth-2:0];
    for (int unsigned step = 1; step < LeftWidth - 1; step = step * 2) begin
      generate_next = generate_bits;
      propagate_next = propagate_bits;
      for (int unsigned i = step; i < LeftWidth - 1; i++) begin
        generate_next[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-step]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-step];
      end
      generate_bits = generate_next;
      propagate_bits = propagate_next;
    end
    return sum[LeftWidth-1] ^ carry[LeftWidth-1] ^ generate_bits[LeftWidth-2];
  endfunction

  // A burst of len + 1 beats fits in count free beats, compared in the same
  // form as the tokens
  function automatic logic len_fits(input len_t len, input logic [LeftWidth-2:0] count);
    return sum_negative(LeftWidth'(len), ~LeftWidth'(count), LeftWidth'(1));
  endfunction

  // These helpers read a few fields of their arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  // The bucket holds the cost after the pending charge, or it is full and
  // smaller than the cost. The pending charge is taken here as a third
  // operand of the compare, so a burst can follow the last one in the next
  // clock. Pending charge and cost together never exceed 2^BeatsWidth beats,
  // so a bucket at or above that always holds them, a negative one never
  // does, and only the low bits of the bucket go into the add. Both charges
  // enter as beats minus one, inverted, which saves an increment.
  function automatic logic bucket_allows(input bucket_state_t state, input len_t len);
    logic [LeftWidth-1:0] low;
    logic [LeftWidth-1:0] pending;  // minus the pending beats
    logic [LeftWidth-1:0] cost;  // minus the burst's beats
    logic negative;
    logic rich;
    logic holds;
    logic oversize;
    negative = state.beats[BucketBeatsWidth-1];
    rich = !negative && (|state.beats[BucketBeatsWidth-2:BeatsWidth]);
    low = LeftWidth'(state.beats[BeatsWidth-1:0]);
    pending = {LeftWidth{state.charged}} & {{SignWidth{1'b1}}, ~state.charged_len};
    cost = {{SignWidth{1'b1}}, ~len};
    holds = rich || (!negative && !sum_negative(low, pending, cost));
    oversize = state.full && !state.charged &&
        (BurstBeatsWidth'(state.burst_beats) <= BurstBeatsWidth'(len));
    return holds || oversize;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
