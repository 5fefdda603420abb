// Scoreboard lane retirement: entry memories, the read pipeline and the output queue.
module chr_order_retire
  import chr_pkg::*;
#(
    parameter  int unsigned Depth   = ScoreboardDepth,
    localparam int unsigned TagBits = $clog2(Depth)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NumContexts-1:0] ctx_halt_i,

    // WRITES
    input logic                      alloc_valid_i,
    input logic        [TagBits-1:0] alloc_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the retired fields are stored
    input quad_t                     alloc_quad_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      alloc_late_i,
    input logic                      ret_valid_i,    // accepted return
    input logic        [TagBits-1:0] ret_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag arrives on ret_tag_i
    input shader_ret_t               ret_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // POP
    output logic               room_o,
    input  logic               pop_i,
    input  logic [TagBits-1:0] pop_tag_i,
    input  logic               pop_noop_i,
    input  logic [       15:0] pop_cov_i,

    // RETIREMENT
    output logic    late_valid_o,
    input  logic    late_ready_i,
    output retire_t late_o,

    // FREED ENTRY
    output logic                free_valid_o,
    output logic  [TagBits-1:0] free_tag_o,
    output ctx_t                free_ctx_o,
    output slot_t               free_slot_o
);

  `include "chr_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef logic [TagBits-1:0] ltag_t;

  typedef struct packed {
    slot_t       slot;
    ctx_t        ctx;
    logic [3:0]  qx;
    logic [3:0]  qy;
    logic        late;
    logic [15:0] coverage;
    plane_t      z;
    quad_state_t st;
  } meta_t;

  typedef struct packed {
    color_t [15:0]    color;
    logic [3:0][23:0] depth;
    logic [15:0]      discard;
  } result_t;

  logic d1_valid_d;
  logic d1_valid_q;
  ltag_t d1_tag_d;
  ltag_t d1_tag_q;
  logic d1_noop_d;
  logic d1_noop_q;
  logic [15:0] d1_cov_d;
  logic [15:0] d1_cov_q;
  logic d2_valid_d;
  logic d2_valid_q;
  ltag_t d2_tag_d;
  ltag_t d2_tag_q;
  logic d2_noop_d;
  logic d2_noop_q;
  meta_t d2_meta_d;
  meta_t d2_meta_q;
  result_t d2_result_d;
  result_t d2_result_q;
  logic [15:0] d2_cov_d;
  logic [15:0] d2_cov_q;
  meta_t meta_wdata;
  meta_t meta_rdata;
  result_t result_wdata;
  result_t result_rdata;
  retire_t retire;
  logic [15:0] retire_cov;
  logic out_push_ready;
  logic [OutCountBits-1:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */  // status output of the queue
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign room_o = (32'(out_count) + 32'(d1_valid_q) + 32'(d2_valid_q)) < OutDepth;

  // ENTRY MEMORIES
  assign meta_wdata.slot = alloc_quad_i.slot;
  assign meta_wdata.ctx = alloc_quad_i.ctx;
  assign meta_wdata.qx = alloc_quad_i.qx;
  assign meta_wdata.qy = alloc_quad_i.qy;
  assign meta_wdata.late = alloc_late_i;
  assign meta_wdata.coverage = alloc_quad_i.coverage;
  assign meta_wdata.z = alloc_quad_i.z;
  assign meta_wdata.st = alloc_quad_i.st;

  chr_ram_1r1w #(
      .Width($bits(meta_t)),
      .Depth(Depth)
  ) u_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pop_i),
      .raddr_i(pop_tag_i),
      .rdata_o(meta_rdata),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_tag_i),
      .wdata_i(meta_wdata)
  );

  assign result_wdata.color   = ret_i.color;
  assign result_wdata.depth   = ret_i.depth;
  assign result_wdata.discard = ret_i.discard;

  chr_ram_1r1w #(
      .Width($bits(result_t)),
      .Depth(Depth)
  ) u_result (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pop_i),
      .raddr_i(pop_tag_i),
      .rdata_o(result_rdata),
      .we_i   (ret_valid_i),
      .waddr_i(ret_tag_i),
      .wdata_i(result_wdata)
  );

  // RETIREMENT PIPELINE
  assign d1_valid_d = pop_i;
  assign d1_tag_d = pop_tag_i;
  assign d1_noop_d = pop_noop_i;
  assign d1_cov_d = pop_cov_i;
  assign d2_valid_d = d1_valid_q;
  assign d2_tag_d = d1_tag_q;
  assign d2_noop_d = d1_noop_q;
  assign d2_meta_d = d1_valid_q ? meta_rdata : d2_meta_q;
  assign d2_result_d = d1_valid_q ? result_rdata : d2_result_q;
  assign d2_cov_d = d1_valid_q ? d1_cov_q : d2_cov_q;

  // A no-op never returned, so its result entry holds stale data.
  always_comb begin
    retire_cov = d2_meta_q.late ? d2_meta_q.coverage : d2_cov_q;
    retire.slot = d2_meta_q.slot;
    retire.ctx = d2_meta_q.ctx;
    retire.qx = d2_meta_q.qx;
    retire.qy = d2_meta_q.qy;
    retire.late = d2_meta_q.late;
    retire.kill = ctx_halt_i[d2_meta_q.ctx];
    retire.coverage = d2_noop_q ? '0 : (retire_cov & ~d2_result_q.discard);
    retire.color = d2_noop_q ? '0 : d2_result_q.color;
    retire.depth = d2_noop_q ? '0 : d2_result_q.depth;
    retire.z = d2_meta_q.z;
    retire.st = d2_meta_q.st;
  end

  chr_fifo #(
      .Width($bits(retire_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(d2_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (retire),
      .pop_valid_o (late_valid_o),
      .pop_ready_i (late_ready_i),
      .pop_data_o  (late_o),
      .count_o     (out_count),
      .full_o      (out_full)
  );

  assign free_valid_o = d2_valid_q;
  assign free_tag_o   = d2_tag_q;
  assign free_ctx_o   = d2_meta_q.ctx;
  assign free_slot_o  = d2_meta_q.slot;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= d1_valid_d;
      d2_valid_q <= d2_valid_d;
    end
  end

  // Tags and payload are qualified by the flags above and not reset
  always_ff @(posedge clk_i) begin
    d1_tag_q <= d1_tag_d;
    d1_noop_q <= d1_noop_d;
    d1_cov_q <= d1_cov_d;
    d2_tag_q <= d2_tag_d;
    d2_noop_q <= d2_noop_d;
    d2_meta_q <= d2_meta_d;
    d2_result_q <= d2_result_d;
    d2_cov_q <= d2_cov_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(out_never_full_at_push, d2_valid_q |-> out_push_ready)
  `CHR_ASSERT(pop_has_room, pop_i |-> room_o)

endmodule
