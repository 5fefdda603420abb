// First-in first-out queue with valid/ready on both sides.
module chr_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    parameter  bit          UseRam     = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  full_o
);

  `include "chr_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic full_d;
  logic full_q;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // OCCUPANCY
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  assign full_d = (count_d == FullCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      full_q  <= full_d;
    end
  end

  assign push_ready_o = !full_q;
  assign count_o = count_q;
  assign full_o = full_q;

  if (!UseRam) begin : g_flops
    logic [PtrWidth-1:0] wptr_d;
    logic [PtrWidth-1:0] wptr_q;
    logic [PtrWidth-1:0] rptr_d;
    logic [PtrWidth-1:0] rptr_q;
    logic [Depth-1:0][Width-1:0] storage_d;
    logic [Depth-1:0][Width-1:0] storage_q;

    assign wptr_d = push ? next_ptr(wptr_q) : wptr_q;
    assign rptr_d = pop ? next_ptr(rptr_q) : rptr_q;

    always_comb begin
      storage_d = storage_q;
      if (push) begin
        storage_d[wptr_q] = push_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else begin
        wptr_q <= wptr_d;
        rptr_q <= rptr_d;
      end
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      storage_q <= storage_d;
    end

    // Padded to a power of two, so that the read index stays inside the array
    logic [(1 << PtrWidth)-1:0][Width-1:0] storage_read;

    assign storage_read = $bits(storage_read)'(storage_q);
    assign pop_valid_o = (count_q != '0);
    assign pop_data_o  = storage_read[rptr_q];

  end else begin : g_ram
    // The RAM feeds a two-entry output queue, so pop data comes from a flop
    // and a read can be issued every clock. A push into an otherwise empty
    // queue skips the RAM.
    localparam int unsigned OutDepth = 2;

    logic [PtrWidth-1:0] wptr_d;
    logic [PtrWidth-1:0] wptr_q;
    logic [PtrWidth-1:0] rptr_d;
    logic [PtrWidth-1:0] rptr_q;
    logic [CountWidth-1:0] ram_count_d;
    logic [CountWidth-1:0] ram_count_q;
    logic pending_d;  // RAM read data arrives this clock
    logic pending_q;
    logic [1:0] out_count_d;
    logic [1:0] out_count_q;
    logic [OutDepth-1:0][Width-1:0] out_d;
    logic [OutDepth-1:0][Width-1:0] out_q;
    logic [1:0] in_flight;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic insert;
    logic [Width-1:0] insert_data;
    logic [Width-1:0] ram_rdata;
    logic [1:0] kept;

    assign in_flight = out_count_q + {1'b0, pending_q};

    // Entries ahead in the RAM or in flight keep a push out of the bypass.
    assign bypass = push && (ram_count_q == '0) && !pending_q && ((out_count_q < 2'd2) || pop);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0) && ((in_flight < 2'd2) || ((in_flight == 2'd2) && pop));

    chr_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_read),
        .raddr_i(rptr_q),
        .rdata_o(ram_rdata),
        .we_i   (ram_write),
        .waddr_i(wptr_q),
        .wdata_i(push_data_i)
    );

    assign wptr_d = ram_write ? next_ptr(wptr_q) : wptr_q;
    assign rptr_d = ram_read ? next_ptr(rptr_q) : rptr_q;
    assign pending_d = ram_read;

    always_comb begin
      ram_count_d = ram_count_q;
      if (ram_write && !ram_read) begin
        ram_count_d = ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_d = ram_count_q - 1'b1;
      end
    end

    // OUTPUT QUEUE
    assign insert = pending_q || bypass;
    assign insert_data = pending_q ? ram_rdata : push_data_i;
    assign kept = out_count_q - {1'b0, pop};

    always_comb begin
      out_d = out_q;
      if (pop) begin
        out_d[0] = out_q[1];
      end
      if (insert) begin
        out_d[kept[0]] = insert_data;
      end
    end

    assign out_count_d = kept + {1'b0, insert};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q      <= '0;
        rptr_q      <= '0;
        ram_count_q <= '0;
        pending_q   <= 1'b0;
        out_count_q <= '0;
      end else begin
        wptr_q      <= wptr_d;
        rptr_q      <= rptr_d;
        ram_count_q <= ram_count_d;
        pending_q   <= pending_d;
        out_count_q <= out_count_d;
      end
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      out_q <= out_d;
    end

    assign pop_valid_o = (out_count_q != '0);
    assign pop_data_o  = out_q[0];

    `CHR_ASSERT(out_queue_bounded, (in_flight <= 2'd2) && (out_count_q <= 2'd2))
    `CHR_ASSERT(insert_has_room, insert |-> (kept < 2'd2))
    `CHR_ASSERT(bypass_excludes_read, !(pending_q && bypass))
    `CHR_ASSERT(count_split, 32'(count_q) == 32'(ram_count_q) + 32'(pending_q) + 32'(out_count_q))
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic push_stall;
  logic pop_stall;

  assign push_stall = push_valid_i && !push_ready_o;
  assign pop_stall  = pop_valid_o && !pop_ready_i;
`endif

  `CHR_ASSERT(no_overflow, push |-> (count_q < FullCount))
  `CHR_ASSERT(no_underflow, pop |-> (count_q != '0))
  `CHR_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `CHR_ASSERT(full_matches_count, full_q == (count_q == FullCount))
  `CHR_ASSERT(valid_has_entry, pop_valid_o |-> (count_q != '0))
  `CHR_ASSERT(pop_payload_stable, pop_stall |=> pop_valid_o && $stable(pop_data_o))
  `CHR_ASSERT(push_payload_stable, push_stall |=> push_valid_i && $stable(push_data_i))
  `CHR_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `CHR_ASSERT_KNOWN(pop_ready_known, pop_ready_i)

endmodule
