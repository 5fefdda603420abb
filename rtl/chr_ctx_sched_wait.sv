// Waiting-tile store of the scheduler: the dropped and saved tiles of each context.
module chr_ctx_sched_wait
  import chr_pkg::*;
#(
    parameter int unsigned SeqWidth = 2,
    parameter int unsigned Waiting  = 3   // dropped, saved or restarted tiles per context
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NumContexts-1:0] clear_i,  // the context faulted or is in reset

    // Grant of entry 0, with the pass of its sequence number
    input  ctx_t      head_ctx_i,
    input  pass_t     head_pass_i,
    output tile_job_t head_job_o,
    output logic      head_keep_o,  // restarted, protected until its raster ends
    input  logic      pop_i,

    // A stopped tile left work, so it will be restored, or restarted when its
    // context has no save area
    input logic                     save_i,
    input logic                     save_restart_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the pass is rebuilt from its record
    input tile_job_t                save_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [SeqWidth-1:0] save_seq_i,
    input resume_t                  save_resume_i,

    // A tile in PREPARE or a next tile was dropped
    input logic                     drop_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input tile_job_t                drop_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [SeqWidth-1:0] drop_seq_i,
    input logic                     drop_keep_i,

    // Entry 0 is granted first
    input  logic [NumContexts-1:0][SeqWidth-1:0] old_seq_i,       // oldest open pass
    output logic [NumContexts-1:0][ Waiting-1:0] valid_o,
    output logic [   SeqWidth-1:0]               head_seq_o,      // of head_ctx_i
    output logic [NumContexts-1:0]               head_restore_o,
    output logic [NumContexts-1:0]               held_o,          // a restore waits
    output logic [NumContexts-1:0]               behind_o         // a tile of the oldest pass waits
);

  `include "chr_assert.svh"

  // Fields of a tile that the pass record cannot give back
  typedef struct packed {
    logic [7:0]  tx;
    logic [7:0]  ty;
    logic [15:0] index;
    logic        half;
    logic        last;
    logic        restore;
    logic        keep;
    resume_t     resume;
    addr_t       save_base;
  } tile_t;

  logic [NumContexts-1:0][Waiting-1:0] wait_valid_d, wait_valid_q;
  tile_t [NumContexts-1:0][Waiting-1:0] wait_tile_d, wait_tile_q;
  logic [NumContexts-1:0][Waiting-1:0][SeqWidth-1:0] wait_seq_d, wait_seq_q;

  ctx_t  save_ctx;
  tile_t save_tile;
  ctx_t  drop_ctx;
  tile_t drop_tile;

  always_comb begin
    save_tile.tx = save_job_i.tx;
    save_tile.ty = save_job_i.ty;
    save_tile.index = save_job_i.index;
    save_tile.half = save_job_i.half;
    save_tile.last = save_job_i.last_of_pass;
    save_tile.restore = !save_restart_i;
    save_tile.keep = save_restart_i;
    save_tile.resume = save_restart_i ? save_job_i.resume : save_resume_i;
    save_tile.save_base = save_job_i.save_base;
    drop_tile.tx = drop_job_i.tx;
    drop_tile.ty = drop_job_i.ty;
    drop_tile.index = drop_job_i.index;
    drop_tile.half = drop_job_i.half;
    drop_tile.last = drop_job_i.last_of_pass;
    drop_tile.restore = drop_job_i.restore;
    drop_tile.keep = drop_keep_i;
    drop_tile.resume = drop_job_i.resume;
    drop_tile.save_base = drop_job_i.save_base;
  end

  assign save_ctx = save_job_i.pass.ctx;
  assign drop_ctx = drop_job_i.pass.ctx;

  logic drop_placed;

  always_comb begin
    drop_placed  = 1'b0;
    wait_valid_d = wait_valid_q;
    wait_tile_d  = wait_tile_q;
    wait_seq_d   = wait_seq_q;

    // pop from the head
    if (pop_i) begin
      for (int w = 0; w < Waiting - 1; w++) begin
        wait_valid_d[head_ctx_i][w] = wait_valid_q[head_ctx_i][w+1];
        wait_tile_d[head_ctx_i][w]  = wait_tile_q[head_ctx_i][w+1];
        wait_seq_d[head_ctx_i][w]   = wait_seq_q[head_ctx_i][w+1];
      end
      wait_valid_d[head_ctx_i][Waiting-1] = 1'b0;
    end

    // stopped tile to the head, ahead of the dropped ones
    if (save_i) begin
      for (int w = Waiting - 1; w > 0; w--) begin
        wait_valid_d[save_ctx][w] = wait_valid_d[save_ctx][w-1];
        wait_tile_d[save_ctx][w]  = wait_tile_d[save_ctx][w-1];
        wait_seq_d[save_ctx][w]   = wait_seq_d[save_ctx][w-1];
      end
      wait_valid_d[save_ctx][0] = 1'b1;
      wait_tile_d[save_ctx][0]  = save_tile;
      wait_seq_d[save_ctx][0]   = save_seq_i;
    end

    // dropped tile to the tail
    if (drop_i) begin
      drop_placed = 1'b0;
      for (int w = 0; w < Waiting; w++) begin
        if (!wait_valid_d[drop_ctx][w] && !drop_placed) begin
          drop_placed = 1'b1;
          wait_valid_d[drop_ctx][w] = 1'b1;
          wait_tile_d[drop_ctx][w]  = drop_tile;
          wait_seq_d[drop_ctx][w]   = drop_seq_i;
        end
      end
    end

    // A fault or reset forgets the context's dropped and saved tiles.
    for (int c = 0; c < NumContexts; c++) begin
      if (clear_i[c]) begin
        wait_valid_d[c] = '0;
      end
    end
  end

  // Tile fetch has seen the pass's first tile already, so a job granted
  // again is never first of its pass.
  always_comb begin
    head_job_o = '0;
    head_job_o.tx = wait_tile_q[head_ctx_i][0].tx;
    head_job_o.ty = wait_tile_q[head_ctx_i][0].ty;
    head_job_o.index = wait_tile_q[head_ctx_i][0].index;
    head_job_o.half = wait_tile_q[head_ctx_i][0].half;
    head_job_o.last_of_pass = wait_tile_q[head_ctx_i][0].last;
    head_job_o.restore = wait_tile_q[head_ctx_i][0].restore;
    head_job_o.resume = wait_tile_q[head_ctx_i][0].resume;
    head_job_o.save_base = wait_tile_q[head_ctx_i][0].save_base;
    head_job_o.pass = head_pass_i;
  end
  assign head_keep_o = wait_tile_q[head_ctx_i][0].keep;
  assign valid_o = wait_valid_q;
  assign head_seq_o = wait_seq_q[head_ctx_i][0];

  always_comb begin
    held_o   = '0;
    behind_o = '0;
    for (int c = 0; c < NumContexts; c++) begin
      head_restore_o[c] = wait_tile_q[c][0].restore;
      for (int w = 0; w < Waiting; w++) begin
        if (wait_valid_q[c][w] && wait_tile_q[c][w].restore) begin
          held_o[c] = 1'b1;
        end
        if (wait_valid_q[c][w] && (wait_seq_q[c][w] == old_seq_i[c])) begin
          behind_o[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      wait_seq_q   <= '0;
    end else begin
      wait_valid_q <= wait_valid_d;
      wait_seq_q   <= wait_seq_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    wait_tile_q <= wait_tile_d;
  end

  // ASSERTIONS
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_check
    for (genvar w = 1; w < Waiting; w++) begin : g_entry_check
      `CHR_ASSERT(wait_in_order, wait_valid_q[c][w] |-> wait_valid_q[c][w-1])
    end
    `CHR_ASSERT(wait_room,
                !(wait_valid_q[c][Waiting-1] && ((save_i && (save_ctx == ctx_t'(c))) ||
                (drop_i && (drop_ctx == ctx_t'(c)))) &&
                !(pop_i && (head_ctx_i == ctx_t'(c)))))
    `CHR_ASSERT(wait_room_two,
                !(wait_valid_q[c][Waiting-2] && save_i && drop_i && (save_ctx == ctx_t'(c)) &&
                  (drop_ctx == ctx_t'(c)) && !(pop_i && (head_ctx_i == ctx_t'(c)))))
  end

endmodule
