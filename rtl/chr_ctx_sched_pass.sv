// Pass bookkeeping of the scheduler: iterators, open passes, stores, faults and resets.
module chr_ctx_sched_pass
  import chr_pkg::*;
#(
    parameter int unsigned SeqWidth = 2,
    parameter int unsigned MaxOpen = 3,  // passes accepted and not ended, per context
    localparam int unsigned OpenWidth = $clog2(MaxOpen + 1),
    localparam int unsigned StoreCountWidth = 4
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic active_i,
    /* verilator lint_off UNUSEDSIGNAL */  // SAVE_BASE only
    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PASSES
    input  logic  [NumContexts-1:0] pass_valid_i,
    output logic  [NumContexts-1:0] pass_ready_o,
    input  pass_t [NumContexts-1:0] pass_i,
    output logic  [NumContexts-1:0] pass_done_o,

    // CONTEXT CONTROL
    input  logic       [    NumContexts-1:0] ctx_reset_i,
    output logic       [    NumContexts-1:0] ctx_reset_done_o,
    input  logic       [    NumContexts-1:0] ctx_busy_i,
    input  fault_evt_t [NumFaultSources-1:0] fault_i,
    output fault_evt_t [    NumContexts-1:0] fault_rec_o,
    output logic       [    NumContexts-1:0] halt_o,
    output logic       [    NumContexts-1:0] tile_cnt_o,

    // Tile iterators
    input ctx_t grant_ctx_i,
    input logic advance_i,  // the iterator's tile is granted
    output logic [NumContexts-1:0] iter_valid_o,
    output logic [NumContexts-1:0][SeqWidth-1:0] iter_seq_o,
    output tile_job_t iter_job_o,  // tile of grant_ctx_i

    // Pass of a waiting tile of grant_ctx_i
    input  logic  [SeqWidth-1:0] wait_seq_i,
    output pass_t                wait_pass_o,

    // Open passes
    output logic [NumContexts-1:0][SeqWidth-1:0] old_seq_o,  // oldest open pass
    output logic [NumContexts-1:0] open_any_o,
    output logic [NumContexts-1:0] tex_pend_o,
    input logic [NumContexts-1:0] old_tile_open_i,  // a tile of the oldest pass is left
    input logic [NumContexts-1:0] slot_holds_i,  // a slot holds a tile of the context

    // Stores
    input  logic                   store_take_i,
    input  ctx_t                   store_ctx_i,
    input  logic                   store_counted_i,    // neither discarded nor saved
    input  logic                   store_acked_i,
    input  ctx_t                   store_acked_ctx_i,
    output logic [NumContexts-1:0] stores_idle_o,      // every store acknowledged

    // Texture units
    output logic  tex_pass_valid_o,
    output ctx_t  tex_pass_ctx_o,
    output addr_t tex_pass_desc_o
);

  `include "chr_assert.svh"

  // CONTEXT STATE
  logic [NumContexts-1:0] iter_valid_d, iter_valid_q;
  pass_t [NumContexts-1:0] iter_pass;
  logic [NumContexts-1:0][7:0] tx_d, tx_q;
  logic [NumContexts-1:0][7:0] ty_d, ty_q;
  logic [NumContexts-1:0][15:0] index_d, index_q;  // tile index k of the next tile
  logic [NumContexts-1:0] half_d, half_q;  // second half of an RGBA16F tile next
  logic [NumContexts-1:0][SeqWidth-1:0] iter_seq_d, iter_seq_q;
  logic [NumContexts-1:0][OpenWidth-1:0] open_d, open_q;  // passes accepted, not ended
  logic [NumContexts-1:0][SeqWidth-1:0] old_seq_d, old_seq_q;  // oldest open pass
  logic [NumContexts-1:0] tex_pend_d, tex_pend_q;
  logic [NumContexts-1:0][StoreCountWidth-1:0] stores_d, stores_q;  // stores not acked
  logic [NumContexts-1:0] faulted_d, faulted_q;
  logic [NumContexts-1:0] reset_done_d, reset_done_q;
  logic [NumContexts-1:0] halt_d, halt_q;
  addr_t [NumContexts-1:0] save_base_q;  // a write takes effect one clock later

  // OUTPUT REGISTERS
  logic tex_valid_d, tex_valid_q;
  ctx_t tex_ctx_d, tex_ctx_q;
  addr_t tex_desc_d, tex_desc_q;
  logic [NumContexts-1:0] pass_done_d, pass_done_q;
  logic [NumContexts-1:0] reset_pulse_d, reset_pulse_q;
  logic [NumContexts-1:0] tile_cnt_d, tile_cnt_q;
  fault_evt_t [NumContexts-1:0] fault_rec_d, fault_rec_q;

  // PASS RECORD
  // Every open pass of a context is kept by its sequence number, which counts
  // modulo MaxOpen. A tile taken back from its slot keeps only its sequence
  // number, and its job is rebuilt from the record when it is granted again.
  // A pass that has ended can still have a tile in STORE whose number matches
  // a younger pass, but that tile holds its own job and its number is no
  // longer compared.
  pass_t [NumContexts-1:0][MaxOpen-1:0] record_d, record_q;

  function automatic logic [SeqWidth-1:0] seq_add(input logic [SeqWidth-1:0] seq,
                                                  input logic [OpenWidth-1:0] count);
    logic [SeqWidth:0] sum;
    sum = (SeqWidth + 1)'(seq) + (SeqWidth + 1)'(count);
    return (sum >= (SeqWidth + 1)'(MaxOpen)) ? SeqWidth'(sum - (SeqWidth + 1)'(MaxOpen)) :
        SeqWidth'(sum);
  endfunction

  // Record reads and writes compare the sequence number with each entry, so
  // that no index reaches past MaxOpen when SeqWidth holds more values.
  function automatic pass_t record_read(input pass_t [MaxOpen-1:0] records,
                                        input logic [SeqWidth-1:0] seq);
    pass_t pass;
    pass = records[0];
    for (int e = 1; e < MaxOpen; e++) begin
      if (seq == SeqWidth'(e)) begin
        pass = records[e];
      end
    end
    return pass;
  endfunction

  for (genvar c = 0; c < NumContexts; c++) begin : g_iter_pass
    assign iter_pass[c] = record_read(record_q[c], iter_seq_q[c]);
  end

  assign wait_pass_o = record_read(record_q[grant_ctx_i], wait_seq_i);

  // TILE OF THE GRANTED CONTEXT
  // An RGBA16F pass grants every tile twice, once per half.
  logic grant_halves;
  logic grant_tile_done;
  logic grant_last;

  assign grant_halves = (iter_pass[grant_ctx_i].color_fmt == FMT_RGBA16F);
  assign grant_tile_done = !grant_halves || half_q[grant_ctx_i];
  assign grant_last = grant_tile_done &&
      (tx_q[grant_ctx_i] == iter_pass[grant_ctx_i].tiles_x - 1'b1) &&
      (ty_q[grant_ctx_i] == iter_pass[grant_ctx_i].tiles_y - 1'b1);

  always_comb begin
    iter_job_o = '0;
    iter_job_o.tx = tx_q[grant_ctx_i];
    iter_job_o.ty = ty_q[grant_ctx_i];
    iter_job_o.index = index_q[grant_ctx_i];
    iter_job_o.half = half_q[grant_ctx_i];
    iter_job_o.first_of_pass = (tx_q[grant_ctx_i] == '0) && (ty_q[grant_ctx_i] == '0) &&
        !half_q[grant_ctx_i];
    iter_job_o.last_of_pass = grant_last;
    iter_job_o.save_base = save_base_q[grant_ctx_i];
    iter_job_o.pass = iter_pass[grant_ctx_i];
  end

  // PASS END
  // The oldest open pass ends once all its tiles are granted, none of them
  // is still ahead of its store handshake or waiting to be granted again,
  // and every store of the context has been acknowledged.
  logic [NumContexts-1:0] pass_end;

  for (genvar c = 0; c < NumContexts; c++) begin : g_pass_end
    assign pass_end[c] = (open_q[c] != '0) && !halt_q[c] && !ctx_reset_i[c] &&
        !(iter_valid_q[c] && (iter_seq_q[c] == old_seq_q[c])) && !old_tile_open_i[c] &&
        (stores_q[c] == '0);
  end

  // FAULT RECORD
  logic [NumContexts-1:0] fault_new;

  always_comb begin
    fault_new   = '0;
    fault_rec_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      for (int f = NumFaultSources - 1; f >= 0; f--) begin
        if (fault_i[f].valid && (fault_i[f].ctx == ctx_t'(c)) && !faulted_q[c] &&
            !ctx_reset_i[c]) begin
          fault_new[c]   = 1'b1;
          fault_rec_d[c] = fault_i[f];
        end
      end
    end
  end

  // CONTEXT RESET
  logic [NumContexts-1:0] reset_done;

  for (genvar c = 0; c < NumContexts; c++) begin : g_reset_done
    assign reset_done[c] = ctx_reset_i[c] && !reset_done_q[c] && halt_q[c] && !slot_holds_i[c] &&
        !ctx_busy_i[c] && (stores_q[c] == '0) && !tex_pend_q[c];
  end

  // TEXTURE PASS NOTICE
  logic tex_any;
  ctx_t tex_pick;

  always_comb begin
    tex_any  = 1'b0;
    tex_pick = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (tex_pend_q[c]) begin
        tex_any  = 1'b1;
        tex_pick = ctx_t'(c);
      end
    end
  end

  // CONTEXT UPDATE
  always_comb begin
    iter_valid_d = iter_valid_q;
    record_d = record_q;
    tx_d = tx_q;
    ty_d = ty_q;
    index_d = index_q;
    half_d = half_q;
    iter_seq_d = iter_seq_q;
    open_d = open_q;
    old_seq_d = old_seq_q;
    tex_pend_d = tex_pend_q;
    stores_d = stores_q;
    faulted_d = faulted_q | fault_new;
    reset_done_d = reset_done_q;
    pass_done_d = '0;
    reset_pulse_d = '0;
    tile_cnt_d = '0;
    tex_valid_d = 1'b0;
    tex_ctx_d = tex_ctx_q;
    tex_desc_d = tex_desc_q;

    // texture notice
    if (tex_any) begin
      tex_valid_d = 1'b1;
      tex_ctx_d = tex_pick;
      tex_desc_d = record_read(record_q[tex_pick], old_seq_q[tex_pick]).tex_desc_base;
      tex_pend_d[tex_pick] = 1'b0;
    end

    // tile iterator
    if (advance_i) begin
      half_d[grant_ctx_i] = !grant_tile_done;
      if (grant_last) begin
        iter_valid_d[grant_ctx_i] = 1'b0;
      end else if (grant_tile_done) begin
        index_d[grant_ctx_i] = index_q[grant_ctx_i] + 1'b1;
        if (tx_q[grant_ctx_i] == iter_pass[grant_ctx_i].tiles_x - 1'b1) begin
          tx_d[grant_ctx_i] = '0;
          ty_d[grant_ctx_i] = ty_q[grant_ctx_i] + 1'b1;
        end else begin
          tx_d[grant_ctx_i] = tx_q[grant_ctx_i] + 1'b1;
        end
      end
    end

    // store counts
    // Every store handshake, a discarding one included, is acknowledged once.
    if (store_take_i) begin
      stores_d[store_ctx_i]   = stores_d[store_ctx_i] + 1'b1;
      tile_cnt_d[store_ctx_i] = store_counted_i;
    end
    if (store_acked_i) begin
      stores_d[store_acked_ctx_i] = stores_d[store_acked_ctx_i] - 1'b1;
    end

    for (int c = 0; c < NumContexts; c++) begin
      logic [OpenWidth-1:0] open_left;
      logic [ SeqWidth-1:0] new_seq;

      // pass end
      open_left = open_q[c];
      if (pass_end[c]) begin
        pass_done_d[c] = 1'b1;
        open_left = open_q[c] - 1'b1;
        old_seq_d[c] = seq_add(old_seq_q[c], OpenWidth'(1));
        if (open_left != '0) begin
          tex_pend_d[c] = 1'b1;
        end
      end

      // pass accept
      new_seq   = seq_add(old_seq_d[c], open_left);
      open_d[c] = open_left;
      if (pass_valid_i[c] && pass_ready_o[c]) begin
        iter_valid_d[c] = 1'b1;
        for (int e = 0; e < MaxOpen; e++) begin
          if (new_seq == SeqWidth'(e)) begin
            record_d[c][e] = pass_i[c];
          end
        end
        tx_d[c] = '0;
        ty_d[c] = '0;
        index_d[c] = '0;
        half_d[c] = 1'b0;
        iter_seq_d[c] = new_seq;
        open_d[c] = open_left + 1'b1;
        if (open_left == '0) begin
          tex_pend_d[c] = 1'b1;
        end
      end

      // context reset
      if (ctx_reset_i[c]) begin
        iter_valid_d[c] = 1'b0;
        open_d[c] = '0;
        tex_pend_d[c] = 1'b0;
        if (reset_done[c]) begin
          reset_pulse_d[c] = 1'b1;
          reset_done_d[c] = 1'b1;
          faulted_d[c] = 1'b0;
        end
      end else begin
        reset_done_d[c] = 1'b0;
      end
    end

    halt_d = faulted_d | (ctx_reset_i & ~reset_done_d);
  end

  // The next pass is taken from chr_cmd in the clock that grants the last tile
  // of the current one, so the context stays eligible across the boundary.
  for (genvar c = 0; c < NumContexts; c++) begin : g_pass_ready
    assign pass_ready_o[c] = active_i && (open_q[c] < OpenWidth'(MaxOpen)) && !halt_q[c] &&
        !ctx_reset_i[c] && (!iter_valid_q[c] || (advance_i && (grant_ctx_i == ctx_t'(c)) &&
        grant_last));
  end

  // OUTPUTS
  for (genvar c = 0; c < NumContexts; c++) begin : g_open
    assign open_any_o[c] = (open_q[c] != '0);
    assign stores_idle_o[c] = (stores_q[c] == '0);
  end

  assign iter_valid_o = iter_valid_q;
  assign iter_seq_o = iter_seq_q;
  assign old_seq_o = old_seq_q;
  assign tex_pend_o = tex_pend_q;
  assign halt_o = halt_q;
  assign tex_pass_valid_o = tex_valid_q;
  assign tex_pass_ctx_o = tex_ctx_q;
  assign tex_pass_desc_o = tex_desc_q;
  assign pass_done_o = pass_done_q;
  assign ctx_reset_done_o = reset_pulse_q;
  assign tile_cnt_o = tile_cnt_q;
  assign fault_rec_o = fault_rec_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_valid_q <= '0;
      tx_q <= '0;
      ty_q <= '0;
      index_q <= '0;
      half_q <= '0;
      iter_seq_q <= '0;
      open_q <= '0;
      old_seq_q <= '0;
      tex_pend_q <= '0;
      stores_q <= '0;
      faulted_q <= '0;
      reset_done_q <= '0;
      halt_q <= '0;
      tex_valid_q <= 1'b0;
      tex_ctx_q <= '0;
      tex_desc_q <= '0;
      pass_done_q <= '0;
      reset_pulse_q <= '0;
      tile_cnt_q <= '0;
      fault_rec_q <= '0;
      save_base_q <= '0;
    end else begin
      iter_valid_q <= iter_valid_d;
      tx_q <= tx_d;
      ty_q <= ty_d;
      index_q <= index_d;
      half_q <= half_d;
      iter_seq_q <= iter_seq_d;
      open_q <= open_d;
      old_seq_q <= old_seq_d;
      tex_pend_q <= tex_pend_d;
      stores_q <= stores_d;
      faulted_q <= faulted_d;
      reset_done_q <= reset_done_d;
      halt_q <= halt_d;
      tex_valid_q <= tex_valid_d;
      tex_ctx_q <= tex_ctx_d;
      tex_desc_q <= tex_desc_d;
      pass_done_q <= pass_done_d;
      reset_pulse_q <= reset_pulse_d;
      tile_cnt_q <= tile_cnt_d;
      fault_rec_q <= fault_rec_d;
      for (int c = 0; c < NumContexts; c++) begin
        save_base_q[c] <= cfg_i[c].save_base;
      end
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    record_q <= record_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(store_ack_expected, store_acked_i |-> (stores_q[store_acked_ctx_i] != '0))
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_check
    `CHR_ASSERT(open_no_wrap, (open_q[c] == OpenWidth'(MaxOpen)) && !ctx_reset_i[c] |=> (open_q[c] != '0))
    `CHR_ASSERT(stores_no_wrap, stores_q[c] != '1)
    `CHR_ASSERT(fault_once, fault_rec_o[c].valid |-> faulted_q[c])
    `CHR_ASSERT(seq_in_record,
                (old_seq_q[c] < SeqWidth'(MaxOpen)) && (iter_seq_q[c] < SeqWidth'(MaxOpen)))
  end

endmodule
