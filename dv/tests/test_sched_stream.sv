// SLOT FEED BESIDE A REGULATED STREAM
// Context 1 renders tiles whose streams arrive at 1/4 byte per clock, context 0 a flat pass
// with both unregulated and neither of priority. Each tile of context 0 is timed from its
// prep_done to RASTER, alone and beside context 1, since a slot whose stream is still
// arriving must not hold the feed for another context.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam longint unsigned StmFeedSlack = 256;  // clocks over the worst wait alone
localparam logic [31:0] StmSlowRate = 32'h0040;   // 1/4 byte per clock
localparam int unsigned StmBucket = 256;

// FEED MONITOR
bit              stm_watch;
longint unsigned stm_prepared [NumSlots];
bit              stm_ready [NumSlots];
slot_state_e     stm_state_q [NumSlots];
shr_client_t     stm_feed [NumContexts];   // prep_done to RASTER of each tile
longint unsigned stm_fed_slow [NumContexts];  // clocks fed before tile fetch held the stream

task automatic stm_watch_start();
  for (int s = 0; s < NumSlots; s++) begin
    stm_ready[s] = 1'b0;
    stm_state_q[s] = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
  end
  for (int c = 0; c < NumContexts; c++) begin
    stm_feed[c] = '{0, 0, 0};
    stm_fed_slow[c] = 0;
  end
  stm_watch = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && stm_watch) begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_state_e state;
      int unsigned ctx;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
      ctx = u_dut.u_ctx_sched.slot_job_o[s].pass.ctx;
      if (u_dut.u_ctx_sched.prep_done_i && (u_dut.u_ctx_sched.prep_done_slot_i == s) &&
          state == SLOT_PREPARE) begin
        stm_prepared[s] = cycle;
        stm_ready[s] = 1'b1;
      end
      if (state == SLOT_RASTER && stm_state_q[s] == SLOT_PREPARE && stm_ready[s]) begin
        stm_feed[ctx].answered++;
        stm_feed[ctx].wait_sum += cycle - stm_prepared[s];
        if (cycle - stm_prepared[s] > stm_feed[ctx].wait_worst) begin
          stm_feed[ctx].wait_worst = cycle - stm_prepared[s];
        end
      end
      if (state != SLOT_PREPARE) stm_ready[s] = 1'b0;
      if (u_dut.u_ctx_sched.raster_go_o && (u_dut.u_ctx_sched.raster_slot_o == s) &&
          !u_dut.u_tile_fetch.stream_ready_o[s]) begin
        stm_fed_slow[ctx]++;
      end
      stm_state_q[s] = state;
    end
  end
end

task automatic sched_stream_feed(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t flat;
  reg_ctx_t slow;
  render_target_t targets[$];
  shr_client_t solo;
  shr_client_t shared;
  longint unsigned start;
  longint unsigned finish;
  bit ok;

  set_budget(1_500_000);
  passes.push_back(chr_scene_iso_pkg::store_pass(128, 64, 761));
  reg_build(0, passes, RenderHeapOffset, image, expected, flat);
  passes.delete();
  passes.push_back(shr_stream_pass(128, 64, 64, 762));
  reg_build(1, passes, RenderHeapOffset, image, expected, slow);
  iso_repeat_ring(image, flat.ring);
  iso_repeat_ring(expected, flat.ring);
  flat.result = chr_ref_pkg::run_context(expected, flat.ring);
  slow.result = chr_ref_pkg::run_context(expected, slow.ring);
  reg_targets(0, flat, targets);
  reg_targets(1, slow, targets);

  bucket_reset();
  models_benchmark_mode(60, 100);
  reg_load(image, '{flat, slow}, '{0, 1});
  reg_program(0, flat.ring, 32'h1, 1'b0);
  reg_program(1, slow.ring, 32'h1, 1'b0);
  stm_watch_start();

  // Alone
  ring_doorbell(0, 1);
  pass_done_wait(0, 1, 200_000, finish, ok);
  solo = stm_feed[0];

  // Beside context 1, once one of its tiles holds a slot
  regulator_set(1, StmSlowRate, StmBucket);
  ring_doorbell(1, slow.ring.ring_head);
  start = cycle;
  while (!(slot_state_e'(u_dut.u_ctx_sched.slot_state_o[0]) == SLOT_PREPARE &&
           u_dut.u_ctx_sched.slot_job_o[0].pass.ctx == 1) &&
         !(slot_state_e'(u_dut.u_ctx_sched.slot_state_o[1]) == SLOT_PREPARE &&
           u_dut.u_ctx_sched.slot_job_o[1].pass.ctx == 1) &&
         cycle - start < 20_000) begin
    @(posedge clk);
  end
  wait_cycles(500);
  stm_feed[0] = '{0, 0, 0};
  ring_doorbell(0, 2);
  start = cycle;
  pass_done_wait(0, 2, 400_000, finish, ok);
  shared = stm_feed[0];
  note($sformatf("ctx 0 pass beside ctx 1: %0d clocks", finish - start));
  note($sformatf("ctx 0 prep_done to RASTER: alone %0d tiles, mean %0.1f, worst %0d; beside %0d tiles, mean %0.1f, worst %0d",
                 solo.answered, shr_mean(solo), solo.wait_worst, shared.answered,
                 shr_mean(shared), shared.wait_worst));
  note($sformatf("clocks fed before tile fetch held the stream: ctx 0 %0d, ctx 1 %0d",
                 stm_fed_slow[0], stm_fed_slow[1]));
  check(solo.answered != 0 && shared.answered != 0, "ctx 0 fed no tile in one of the runs");
  check(shared.wait_worst <= solo.wait_worst + StmFeedSlack,
        $sformatf("a prepared tile of ctx 0 waited %0d clocks for the feed beside ctx 1, at most %0d alone",
                  shared.wait_worst, solo.wait_worst));
  check(stm_fed_slow[1] == 0,
        $sformatf("ctx 1 was fed for %0d clocks before its stream was in", stm_fed_slow[1]));

  // Context 1 unregulated to the end
  regulator_change(1, 0, StmBucket);
  pass_done_wait(1, 1, 400_000, finish, ok);
  stm_watch = 1'b0;
  reg_check_context(1, slow.ring, slow.result);
  reg_texel_report();
  reg_compare(expected, targets, test_name);
  bucket_report();
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic sched_stream_test_names(output string names[$]);
  names = '{"sched_stream_feed"};
endtask

task automatic run_sched_stream_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "sched_stream_feed": sched_stream_feed(passed);
    default: found = 1'b0;
  endcase
  stm_watch = 1'b0;
  bucket_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
