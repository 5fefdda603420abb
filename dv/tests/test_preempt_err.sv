// PREEMPTION TESTS
// Expected images are the model's without preemption, so a preemption must leave no trace.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned PreemptVictim = 0;
localparam int unsigned PreemptPriority = 1;
localparam addr_t PreemptRecoveryOffset = 32'h0080_0000;
localparam longint unsigned PreemptStopTimeout = 20_000;
// C of Preemption: drain and waiting, then the save and the restore at one beat per clock
localparam longint unsigned PreemptCostBound = 1_936 + 2 * SaveAreaBytes / AxiBeatBytes;
localparam int unsigned PreemptRateQuarter = 32'h0400;  // REG_RATE of 4 bytes per clock
localparam longint PreemptBucketFloor = -64'sd65536 * 256;

// Tile 0 waits for its first stream, so a stop there finds no finished triangle. Later tiles
// are stopped mid-stream, with the victim's previous tile still draining or storing.
bit preempt_skip_first = 1'b1;

// PREEMPTION MONITOR
// Reads the scheduler's documented ports and the memory bus. A stop is a preempt pulse that
// finds a victim tile in RASTER, a cut is the rasterizer's end of a stopped victim tile, and
// every write burst of the victim into its save area is kept with the clock of its last data
// beat. Reads of the save area are the restores.
typedef struct {
  longint unsigned cycle;
  int unsigned     slot;
  int unsigned     tile;
  bit              restore;
  longint          bucket;  // the victim's bucket in the model below, 1/256 byte
} preempt_stop_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     slot;
  int unsigned     tile;  // of the last stop of the slot
  resume_t         resume;
} preempt_cut_t;

typedef struct {
  longint unsigned aw_cycle;
  longint unsigned beat_cycle;  // last data beat accepted, 0 until then
  addr_t           addr;
  int unsigned     bytes;
  longint unsigned serial;      // write bursts of the victim so far, this one included
} preempt_save_burst_t;

typedef struct {
  longint unsigned cycle;
  addr_t           addr;
  int unsigned     bytes;
  bit              answered;  // every save burst before it had its write response
} preempt_read_t;

typedef struct {
  longint unsigned cycle;
  logic [31:0]     words[64];
  preempt_cut_t    cut;
} preempt_record_t;

bit                  preempt_watch;
int unsigned         preempt_victim;
addr_t               preempt_save_base;
int unsigned         preempt_pulses;
int unsigned         preempt_drops;        // pulses that found a victim tile in PREPARE
preempt_stop_t       preempt_stops[$];
preempt_cut_t        preempt_cuts[$];  // cuts that end in a save
bit                  preempt_cut_seen;  // a cut, kept once its slot leaves RASTER
preempt_cut_t        preempt_cut_next;
preempt_save_burst_t preempt_saves[$];
preempt_read_t       preempt_reads[$];
preempt_record_t     preempt_records[$];
longint unsigned     preempt_aw_beats;
longint unsigned     preempt_w_beats;
longint unsigned     preempt_beat_ends[$];   // W beat count that ends a save burst ...
int unsigned         preempt_beat_index[$];  // ... and that burst's place in preempt_saves
longint unsigned     preempt_victim_aw;
longint unsigned     preempt_victim_b;
longint unsigned     preempt_save_total;     // save bytes announced on AW
longint unsigned     preempt_save_landed;    // of them with every data beat accepted
longint unsigned     preempt_restore_total;  // save-area bytes read
int unsigned         preempt_restores;       // restores begun
int unsigned         preempt_overlaps;       // saves begun before the previous was restored
slot_state_e         preempt_state_q [NumSlots];
longint unsigned     preempt_enter [NumSlots];   // clock the slot last entered RASTER
int unsigned         preempt_blocks [NumSlots];  // 8x8 blocks rasterized since then
int unsigned         preempt_client_saves;   // save requests at the write client
int unsigned         preempt_client_plain;   // of them without the exempt bit
int unsigned         preempt_client_quiet;   // of them while ctx_exempt_o was low

// The victim's bucket, for a REG_RATE and REG_BURST written before its first request, in
// 1/256 byte. A burst is untokened when the bucket lacks its cost and is not full with a
// REG_BURST below the cost, with two clocks of refill as slack.
bit                  preempt_bucket_on;
longint              preempt_bucket;
longint              preempt_bucket_rate;
longint              preempt_bucket_full;
longint unsigned     preempt_untokened_from;  // clock from which untokened bursts are late
int unsigned         preempt_untokened_early;
int unsigned         preempt_untokened_late;

function automatic bit preempt_in_save(input addr_t addr, input int unsigned bytes);
  return addr >= preempt_save_base && addr + addr_t'(bytes) <= preempt_save_base + SaveAreaBytes;
endfunction

task automatic preempt_watch_start(input int unsigned victim, input addr_t save_base);
  preempt_victim = victim;
  preempt_save_base = save_base;
  preempt_pulses = 0;
  preempt_drops = 0;
  preempt_stops.delete();
  preempt_cuts.delete();
  preempt_cut_seen = 1'b0;
  preempt_saves.delete();
  preempt_reads.delete();
  preempt_records.delete();
  preempt_aw_beats = 0;
  preempt_w_beats = 0;
  preempt_beat_ends.delete();
  preempt_beat_index.delete();
  preempt_victim_aw = 0;
  preempt_victim_b = 0;
  preempt_save_total = 0;
  preempt_save_landed = 0;
  preempt_restore_total = 0;
  preempt_restores = 0;
  preempt_overlaps = 0;
  for (int slot = 0; slot < NumSlots; slot++) begin
    preempt_state_q[slot] = SLOT_FREE;
    preempt_enter[slot] = 0;
    preempt_blocks[slot] = 0;
  end
  preempt_client_saves = 0;
  preempt_client_plain = 0;
  preempt_client_quiet = 0;
  preempt_bucket_on = 1'b0;
  preempt_bucket = 0;
  preempt_untokened_from = 64'hFFFF_FFFF_FFFF_FFFF;
  preempt_untokened_early = 0;
  preempt_untokened_late = 0;
  preempt_watch = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && preempt_watch) begin
    // Scheduler ports
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (u_dut.u_ctx_sched.slot_state_o[slot] == SLOT_RASTER &&
          preempt_state_q[slot] != SLOT_RASTER) begin
        preempt_enter[slot] = cycle;
        preempt_blocks[slot] = 0;
      end
      preempt_state_q[slot] = u_dut.u_ctx_sched.slot_state_o[slot];
    end
    if (u_dut.u_ctx_sched.raster_block_i) preempt_blocks[u_dut.u_ctx_sched.raster_block_slot_i]++;
    if (u_dut.u_ctx_sched.preempt_valid_o) begin
      int unsigned slot;
      slot = u_dut.u_ctx_sched.preempt_slot_o;
      preempt_pulses++;
      if (u_dut.u_ctx_sched.slot_job_o[slot].pass.ctx == ctx_t'(preempt_victim)) begin
        if (u_dut.u_ctx_sched.slot_state_o[slot] == SLOT_RASTER) begin
          preempt_stop_t stop;
          stop.cycle = cycle;
          stop.slot = slot;
          stop.tile = handover_job_tile(u_dut.u_ctx_sched.slot_job_o[slot]);
          stop.restore = u_dut.u_ctx_sched.slot_job_o[slot].restore;
          stop.bucket = preempt_bucket;
          preempt_stops.push_back(stop);
          note($sformatf("stop: slot %0d tile %0d%s", slot, stop.tile,
                         stop.restore ? " (restore job)" : ""));
        end else if (u_dut.u_ctx_sched.slot_state_o[slot] == SLOT_PREPARE) begin
          preempt_drops++;
          note($sformatf("drop: slot %0d in PREPARE", slot));
        end
      end
    end
    // A suspended tile stays in RASTER after its cut and saves nothing.
    if (preempt_cut_seen) begin
      preempt_cut_seen = 1'b0;
      if (u_dut.u_ctx_sched.slot_state_o[preempt_cut_next.slot] != SLOT_RASTER) begin
        preempt_cuts.push_back(preempt_cut_next);
        note($sformatf("cut: slot %0d resume record %0d block %0d state %0d",
                       preempt_cut_next.slot, preempt_cut_next.resume.rec,
                       preempt_cut_next.resume.block, preempt_cut_next.resume.state));
      end else begin
        note($sformatf("suspended: slot %0d resume record %0d block %0d state %0d",
                       preempt_cut_next.slot, preempt_cut_next.resume.rec,
                       preempt_cut_next.resume.block, preempt_cut_next.resume.state));
      end
    end
    if (u_dut.u_ctx_sched.raster_done_i && u_dut.u_ctx_sched.raster_done_cut_i &&
        u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.raster_done_slot_i].pass.ctx ==
        ctx_t'(preempt_victim)) begin
      preempt_cut_next.cycle = cycle;
      preempt_cut_next.slot = u_dut.u_ctx_sched.raster_done_slot_i;
      preempt_cut_next.tile = 0;
      foreach (preempt_stops[i]) begin
        if (preempt_stops[i].slot == preempt_cut_next.slot) preempt_cut_next.tile = preempt_stops[i].tile;
      end
      preempt_cut_next.resume = u_dut.u_ctx_sched.raster_done_resume_i;
      preempt_cut_seen = 1'b1;
    end
    if (u_dut.u_mem_port.wr_req_valid_i[WrTileBuf] && u_dut.u_mem_port.wr_req_ready_o[WrTileBuf] &&
        u_dut.u_mem_port.wr_req_i[WrTileBuf].ctx == ctx_t'(preempt_victim) &&
        preempt_in_save(u_dut.u_mem_port.wr_req_i[WrTileBuf].addr, 1)) begin
      preempt_client_saves++;
      if (!u_dut.u_mem_port.wr_req_i[WrTileBuf].exempt) preempt_client_plain++;
      if (!u_dut.u_ctx_sched.ctx_exempt_o[preempt_victim]) preempt_client_quiet++;
    end

    // Bucket, both bursts of a clock against its level before either charge
    if (preempt_bucket_on) begin
      longint level;
      if (preempt_bucket + preempt_bucket_rate > preempt_bucket_full) begin
        if (preempt_bucket < preempt_bucket_full) preempt_bucket = preempt_bucket_full;
      end else begin
        preempt_bucket += preempt_bucket_rate;
      end
      level = preempt_bucket;
      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == preempt_victim) begin
        preempt_charge(level, 256 * (longint'(m_axi_arlen) + 1) * AxiBeatBytes, m_axi_araddr);
      end
      if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == preempt_victim) begin
        preempt_charge(level, 256 * (longint'(m_axi_awlen) + 1) * AxiBeatBytes, m_axi_awaddr);
      end
      if (preempt_bucket < PreemptBucketFloor) preempt_bucket = PreemptBucketFloor;
    end

    // Memory bus
    if (m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == preempt_victim) preempt_victim_b++;
    if (m_axi_awvalid && m_axi_awready) begin
      preempt_aw_beats += longint'(m_axi_awlen) + 1;
      if (int'(m_axi_awid) == preempt_victim) begin
        preempt_victim_aw++;
        if (preempt_in_save(m_axi_awaddr, (int'(m_axi_awlen) + 1) * AxiBeatBytes)) begin
          preempt_save_burst_t burst;
          if (preempt_save_total % SaveAreaBytes == 0 &&
              preempt_restore_total < preempt_save_total) begin
            preempt_overlaps++;
            note("save: begins while the previous save has not been read back");
          end
          preempt_save_total += (longint'(m_axi_awlen) + 1) * AxiBeatBytes;
          burst.aw_cycle = cycle;
          burst.beat_cycle = 0;
          burst.addr = m_axi_awaddr;
          burst.bytes = (int'(m_axi_awlen) + 1) * AxiBeatBytes;
          burst.serial = preempt_victim_aw;
          preempt_saves.push_back(burst);
          preempt_beat_ends.push_back(preempt_aw_beats);
          preempt_beat_index.push_back(preempt_saves.size() - 1);
        end
      end
    end
    if (m_axi_wvalid && m_axi_wready) preempt_w_beats++;
    while (preempt_beat_ends.size() != 0 && preempt_w_beats >= preempt_beat_ends[0]) begin
      preempt_saves[preempt_beat_index[0]].beat_cycle = cycle;
      preempt_save_landed += preempt_saves[preempt_beat_index[0]].bytes;
      if (preempt_save_landed % SaveAreaBytes == 0) begin
        note($sformatf("save: last beat of save %0d accepted", preempt_save_landed / SaveAreaBytes));
      end
      void'(preempt_beat_ends.pop_front());
      void'(preempt_beat_index.pop_front());
    end
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == preempt_victim &&
        preempt_in_save(m_axi_araddr, (int'(m_axi_arlen) + 1) * AxiBeatBytes)) begin
      preempt_read_t read;
      longint unsigned newest;
      newest = 0;
      foreach (preempt_saves[i]) newest = preempt_saves[i].serial;
      read.cycle = cycle;
      read.addr = m_axi_araddr;
      read.bytes = (int'(m_axi_arlen) + 1) * AxiBeatBytes;
      read.answered = preempt_victim_b >= newest;
      preempt_reads.push_back(read);

      // The record as memory holds it when a restore begins, paired with the cut of its save
      if (preempt_restore_total % SaveAreaBytes == 0) begin
        preempt_record_t record;
        record.cycle = cycle;
        for (int w = 0; w < 64; w++) begin
          record.words[w] = u_mem.read_word(preempt_save_base + SaveRecordOffset + addr_t'(4 * w));
        end
        record.cut.cycle = 0;
        record.cut.slot = 0;
        record.cut.tile = 0;
        record.cut.resume = '0;
        if (preempt_restores < preempt_cuts.size()) record.cut = preempt_cuts[preempt_restores];
        preempt_records.push_back(record);
        preempt_restores++;
        note($sformatf("restore: read %0d of the save area begins at 0x%08h", preempt_restores,
                       m_axi_araddr));
      end
      preempt_restore_total += read.bytes;
    end
  end
end

function automatic void preempt_charge(input longint level, input longint cost, input addr_t addr);
  longint slack;
  slack = 2 * preempt_bucket_rate + 1;
  if (level + slack < cost && !(preempt_bucket_full < cost && level + slack >= preempt_bucket_full)) begin
    if (cycle < preempt_untokened_from) preempt_untokened_early++;
    else begin
      preempt_untokened_late++;
      if (preempt_untokened_late <= 4) begin
        $display("[%0t] victim burst at %08h of %0d bytes issued with %0d bytes in the bucket",
                 $time, addr, cost / 256, level / 256);
      end
    end
  end
  preempt_bucket -= cost;
endfunction

task automatic preempt_bucket_start(input int unsigned rate, input int unsigned burst);
  preempt_bucket_rate = rate;
  preempt_bucket_full = 256 * longint'(burst);
  preempt_bucket = preempt_bucket_full;
  preempt_bucket_on = 1'b1;
endtask

// Save bytes announced on AW from clock first on, and the clock of the last data beat of
// those bursts (0 while a beat is missing).
function automatic void preempt_save_span(input longint unsigned first, output longint unsigned bytes,
                                          output longint unsigned aw_first,
                                          output longint unsigned beat_last);
  bit missing;
  bytes = 0;
  aw_first = 0;
  beat_last = 0;
  missing = 1'b0;
  foreach (preempt_saves[i]) begin
    if (preempt_saves[i].aw_cycle < first) continue;
    if (bytes == 0) aw_first = preempt_saves[i].aw_cycle;
    bytes += preempt_saves[i].bytes;
    if (preempt_saves[i].beat_cycle == 0) missing = 1'b1;
    else if (preempt_saves[i].beat_cycle > beat_last) beat_last = preempt_saves[i].beat_cycle;
  end
  if (missing) beat_last = 0;
endfunction

function automatic longint unsigned preempt_read_bytes(input longint unsigned first,
                                                       input longint unsigned last);
  longint unsigned bytes;
  bytes = 0;
  foreach (preempt_reads[i]) begin
    if (preempt_reads[i].cycle >= first && preempt_reads[i].cycle <= last) begin
      bytes += preempt_reads[i].bytes;
    end
  end
  return bytes;
endfunction

// SLOT HELPERS
function automatic bit preempt_slot_held(input int unsigned slot, input int unsigned ctx);
  return u_dut.u_ctx_sched.slot_state_o[slot] != SLOT_FREE &&
         u_dut.u_ctx_sched.slot_job_o[slot].pass.ctx == ctx_t'(ctx);
endfunction

// A victim tile, not the last of its pass (nor the first with preempt_skip_first) and not a
// restore, is fed in RASTER and entered it at most fresh clocks ago, and the other slot is the victim's as well, so that a priority tile finds no free slot
// and the fed tile has most of its stream still to send.
function automatic bit preempt_victim_fed(input int unsigned victim, input longint unsigned fresh);
  int unsigned fed;
  tile_job_t job;
  if (!u_dut.u_ctx_sched.raster_go_o) return 1'b0;
  fed = u_dut.u_ctx_sched.raster_slot_o;
  job = u_dut.u_ctx_sched.slot_job_o[fed];
  if (u_dut.u_ctx_sched.slot_state_o[fed] != SLOT_RASTER || !preempt_slot_held(fed, victim) ||
      job.restore || cycle - preempt_enter[fed] > fresh ||
      (preempt_skip_first && handover_job_tile(job) == 0) ||
      handover_job_tile(job) + 1 >= int'(job.pass.tiles_x) * int'(job.pass.tiles_y)) begin
    return 1'b0;
  end
  for (int slot = 0; slot < NumSlots; slot++) begin
    if (!preempt_slot_held(slot, victim)) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic preempt_wait_fed(input int unsigned victim, input longint unsigned fresh,
                                input longint unsigned timeout, output bit ok);
  longint unsigned start;
  start = cycle;
  ok = 1'b0;
  while (!ok && cycle - start <= timeout) begin
    @(posedge clk);
    ok = preempt_victim_fed(victim, fresh);
  end
  if (!ok) fail($sformatf("ctx %0d never held both slots with a tile fed in RASTER", victim));
endtask

// Rings the priority doorbell a random number of clocks after the victim is found fed, and
// waits for a stop and its cut.
task automatic preempt_ring(input int unsigned head, input int unsigned delay_max,
                            input longint unsigned fresh, output bit ok);
  preempt_wait_fed(preempt_victim, fresh, 200_000, ok);
  if (!ok) return;
  wait_cycles(tb_random(0, delay_max));
  preempt_ring_now(head, ok);
endtask

// Rings the priority doorbell at once and waits for a stop and its cut.
task automatic preempt_ring_now(input int unsigned head, output bit ok);
  int unsigned stops;
  int unsigned cuts;
  longint unsigned start;
  stops = preempt_stops.size();
  cuts = preempt_cuts.size();
  ring_doorbell(PreemptPriority, head);
  start = cycle;
  while ((preempt_stops.size() == stops || preempt_cuts.size() == cuts) &&
         cycle - start <= PreemptStopTimeout) begin
    @(posedge clk);
  end
  ok = preempt_stops.size() > stops && preempt_cuts.size() > cuts;
  if (!ok) begin
    fail($sformatf("doorbell to head %0d: no victim tile stopped in RASTER and cut within %0d clocks (%0d stops, %0d cuts, %0d preempt pulses)",
                   head, PreemptStopTimeout, preempt_stops.size() - stops,
                   preempt_cuts.size() - cuts, preempt_pulses));
  end else begin
    note($sformatf("doorbell to head %0d: tile %0d of slot %0d stopped %0d clocks later%s, resume record %0d block %0d state %0d",
                   head, preempt_stops[$].tile, preempt_stops[$].slot, preempt_stops[$].cycle - start,
                   preempt_stops[$].restore ? " (a restored tile)" : "",
                   preempt_cuts[$].resume.rec, preempt_cuts[$].resume.block,
                   preempt_cuts[$].resume.state));
  end
endtask

// Waits until the save that started at or after first has had its last data beat accepted.
task automatic preempt_wait_saved(input longint unsigned first, input longint unsigned timeout,
                                  output longint unsigned beat_last, output bit ok);
  longint unsigned bytes;
  longint unsigned aw_first;
  longint unsigned start;
  start = cycle;
  forever begin
    preempt_save_span(first, bytes, aw_first, beat_last);
    ok = bytes >= SaveAreaBytes && beat_last != 0;
    if (ok || cycle - start > timeout) break;
    @(posedge clk);
  end
  if (!ok) begin
    fail($sformatf("the save did not complete within %0d clocks: %0d of %0d bytes announced",
                   timeout, bytes, SaveAreaBytes));
  end
endtask

task automatic preempt_wait_released(input int unsigned ctx, input longint unsigned timeout,
                                     output bit ok);
  longint unsigned start;
  start = cycle;
  forever begin
    ok = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) if (preempt_slot_held(slot, ctx)) ok = 1'b0;
    if (ok || cycle - start > timeout) break;
    @(posedge clk);
  end
  if (!ok) fail($sformatf("ctx %0d still holds a slot %0d clocks after its fault", ctx, timeout));
endtask

// RECORD CHECK
// The record of a save against the cut that preceded it and the tile's own stream.
task automatic preempt_check_record(input preempt_record_t record, input addr_t tile_table);
  addr_t stream;
  int unsigned count;
  int unsigned state;
  int unsigned kind;
  string what;
  what = $sformatf("save record read back at clock %0d", record.cycle);
  check_eq({what, " tile"}, {16'h0, record.words[0][15:0]}, 32'(record.cut.tile));
  check_eq({what, " half"}, {31'h0, record.words[0][16]}, 32'h0);
  check_eq({what, " resume record"}, {16'h0, record.words[1][15:0]}, 32'(record.cut.resume.rec));
  check_eq({what, " resume block"}, {28'h0, record.words[2][3:0]},
           32'(record.cut.resume.block));
  check_eq({what, " state index"}, {24'h0, record.words[3][7:0]}, 32'(record.cut.resume.state));
  for (int w = 4; w < 8; w++) check_eq($sformatf("%s word %0d", what, w), record.words[w], 32'h0);
  for (int w = 24; w < 56; w++) begin
    check_eq($sformatf("%s word %0d bits 31:24", what, w), {24'h0, record.words[w][31:24]},
             32'h0);
  end
  for (int w = 56; w < 64; w++) check_eq($sformatf("%s word %0d", what, w), record.words[w], 32'h0);

  // The state in force at the resume record, from the stream in memory
  stream = u_mem.read_word(tile_table + addr_t'(8 * record.cut.tile));
  count = u_mem.read_word(tile_table + addr_t'(8 * record.cut.tile + 4)) & 32'hFFFF;
  if (record.cut.resume.rec >= count) begin
    fail($sformatf("%s: resume record %0d of a stream of %0d records", what,
                   record.cut.resume.rec, count));
    return;
  end
  state = 0;
  for (int unsigned j = 0; j < record.cut.resume.rec; j++) begin
    logic [31:0] first;
    first = u_mem.read_word(stream + addr_t'(64 * j));
    if (first[3:0] == 4'd2) state = first[15:8];
  end
  kind = u_mem.read_word(stream + addr_t'(64 * record.cut.resume.rec)) & 32'hF;
  check(kind == 1 || kind == 2, $sformatf("%s: record %0d of tile %0d is of type %0d", what,
                                          record.cut.resume.rec, record.cut.tile, kind));
  check(32'(record.cut.resume.state) == 32'(state),
        $sformatf("%s: resume state %0d, the stream has state %0d in force at record %0d", what,
                  record.cut.resume.state, state, record.cut.resume.rec));
endtask

// EVIDENCE
// A stop in RASTER, its cut and a complete save at SAVE_BASE, all written to the log. Saves
// cut short by a fault are checked by their test.
task automatic preempt_report(input string what, input bit complete_saves);
  longint unsigned save_bytes;
  longint unsigned read_bytes;
  save_bytes = 0;
  foreach (preempt_saves[i]) save_bytes += preempt_saves[i].bytes;
  read_bytes = preempt_read_bytes(0, cycle);
  note($sformatf("%s: %0d preempt pulses, %0d stops in RASTER, %0d cuts, %0d drops in PREPARE, %0d save bytes in %0d bursts, %0d restore bytes, %0d records read back",
                 what, preempt_pulses, preempt_stops.size(), preempt_cuts.size(), preempt_drops,
                 save_bytes, preempt_saves.size(), read_bytes, preempt_records.size()));
  check(preempt_stops.size() != 0, "no victim tile was stopped in RASTER");
  check(preempt_cuts.size() != 0, "the rasterizer cut no victim tile");
  check(preempt_saves.size() != 0, "no save write of the victim reached SAVE_BASE");
  check(preempt_overlaps == 0,
        $sformatf("%0d saves began while an earlier save had not been read back", preempt_overlaps));
  check(preempt_client_quiet == 0,
        $sformatf("%0d of %0d save requests reached the memory port while ctx_exempt was low",
                  preempt_client_quiet, preempt_client_saves));
  check(preempt_client_plain == 0,
        $sformatf("%0d of %0d save requests reached the memory port without the exempt bit",
                  preempt_client_plain, preempt_client_saves));
  if (complete_saves) begin
    check(save_bytes != 0 && save_bytes % SaveAreaBytes == 0,
          $sformatf("%0d save bytes, not a whole number of %0d-byte saves", save_bytes,
                    SaveAreaBytes));
  end
  foreach (preempt_reads[i]) begin
    if (!preempt_reads[i].answered) begin
      fail($sformatf("restore read of 0x%08h at clock %0d issued before the save's write responses returned",
                     preempt_reads[i].addr, preempt_reads[i].cycle));
      break;
    end
  end
endtask

// SCENES
// Full-target layers between random triangles, so that every tile has a long stream and stays
// in RASTER for thousands of clocks. With late set, the layers discard, write shader depth,
// turn early depth off and blend.
function automatic chr_scene_pkg::scene_pass_t preempt_victim_pass(input int unsigned seed,
                                                                   input int unsigned width,
                                                                   input int unsigned height,
                                                                   input int unsigned layers,
                                                                   input bit late);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  chr_scene_pkg::scene_tri_t extra[$];
  rstate_t state;
  rng_t rng;
  int unsigned first;
  int unsigned kinds;
  rng = rng_seed(seed, 32'h9E7E);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 8 * layers;
  options.use_depth_programs = late;
  pass = chr_scene_pkg::random_pass(seed, width, height, options);
  extra = pass.tris;
  pass.tris.delete();
  first = pass.states.size();

  // Layer states
  if (late) begin
    state = chr_scene_pkg::state_depth(32'h0050_6070, CMP_LESS, 1'b1);
    state.shader.program_id = ProgDiscard;
    state.shader.constant = 32'h5A50_6070;
    state.shader.discards = 1'b1;
    state.blend.enable = 1'b1;
    state.blend.src_rgb = BF_SRC_ALPHA;
    state.blend.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    pass.states.push_back(state);
    state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
    state.shader.program_id = ProgDepth;
    state.shader.constant = 32'h0C30_0000;
    state.shader.writes_depth = 1'b1;
    pass.states.push_back(state);
    state = chr_scene_pkg::state_depth(32'h80A0_20A0, CMP_GREATER, 1'b1);
    state.shader.early_z_off = 1'b1;
    state.blend.enable = 1'b1;
    state.blend.dst_rgb = BF_ONE;
    state.blend.dst_alpha = BF_ONE;
    pass.states.push_back(state);
    state = chr_scene_pkg::state_depth(32'hFF10_90F0, CMP_LESS, 1'b1);
    state.shader.program_id = ProgBary;
    state.stencil_test = 1'b1;
    state.front.zpass = SOP_INCR;
    state.back.zpass = SOP_INCR;
    pass.states.push_back(state);
  end else begin
    state = chr_scene_pkg::state_depth(32'hFF30_3030, CMP_LESS, 1'b1);
    state.shader.program_id = ProgBary;
    pass.states.push_back(state);
    state = chr_scene_pkg::state_additive(32'h2010_0804);
    pass.states.push_back(state);
    state = chr_scene_pkg::state_depth(32'hC040_8020, CMP_LEQUAL, 1'b0);
    state.blend.enable = 1'b1;
    state.blend.src_rgb = BF_SRC_ALPHA;
    state.blend.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    pass.states.push_back(state);
  end
  kinds = pass.states.size() - first;

  // Layers, each followed by a share of the random triangles
  for (int unsigned layer = 0; layer < layers; layer++) begin
    int unsigned z;
    z = 24'h10_0000 + 24'(rng_range(rng, 0, 24'hE0_0000));
    chr_scene_pkg::add_triangle(pass, render_ztri(-256 * 3, -256 * 3, 256 * (width + 3), -256 * 3,
                                                  256 * (width + 3), 256 * (height + 3), z,
                                                  z ^ 24'h1F_0000, z ^ 24'h03_F000,
                                                  first + layer % kinds));
    chr_scene_pkg::add_triangle(pass, render_ztri(-256 * 3, -256 * 3, 256 * (width + 3),
                                                  256 * (height + 3), -256 * 3, 256 * (height + 3),
                                                  z, z ^ 24'h03_F000, z ^ 24'h0F_0F00,
                                                  first + (layer + 1) % kinds));
    for (int k = 0; k < 8 && extra.size() != 0; k++) begin
      chr_scene_pkg::add_triangle(pass, extra.pop_front());
    end
  end
  return pass;
endfunction

// A tile whose second triangle has a negative INV_W.
function automatic chr_scene_pkg::scene_pass_t preempt_bad_pass();
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_tri_t shape;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  chr_scene_pkg::add_triangle(pass, render_tri(256 * 2, 256 * 2, 256 * 20, 256 * 2, 256 * 2,
                                               256 * 20, 1, 0));
  shape = render_tri(256 * 8, 256 * 4, 256 * 28, 256 * 8, 256 * 12, 256 * 30, 1, 0);
  shape.v[1].inv_w = 32'hBF80_0000;
  chr_scene_pkg::add_triangle(pass, shape);
  chr_scene_pkg::add_rect(pass, 0, 0, 32, 32, 1, 0);
  return pass;
endfunction

// SETUP
typedef struct {
  reg_ctx_t          victim;
  reg_ctx_t          preemptor;
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  render_target_t    targets[$];
  addr_t             save_base;
} preempt_setup_t;

// Builds both contexts, loads the image and programs the victim, which starts at once. The
// priority context is enabled with its ring in place and no doorbell.
task automatic preempt_start(inout preempt_setup_t setup,
                             input chr_scene_pkg::scene_pass_t victim_passes[$],
                             input chr_scene_pkg::scene_pass_t priority_passes[$],
                             input int unsigned victim_quota, input bit victim_doorbell,
                             input int unsigned rate = 0, input int unsigned burst = 0);
  reg_build(PreemptVictim, victim_passes, RenderHeapOffset, setup.image, setup.expected,
            setup.victim);
  reg_build(PreemptPriority, priority_passes, RenderHeapOffset, setup.image, setup.expected,
            setup.preemptor);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  setup.preemptor.result = chr_ref_pkg::run_context(setup.expected, setup.preemptor.ring);
  setup.save_base = region(PreemptVictim) + SaveOffset;
  setup.targets.delete();
  reg_targets(PreemptVictim, setup.victim, setup.targets);
  reg_targets(PreemptPriority, setup.preemptor, setup.targets);
  setup.targets.push_back(pre_save_target(PreemptVictim, setup.save_base));
  note($sformatf("victim ctx %0d: %0d tiles, %0d to %0d quads; priority ctx %0d: %0d tiles, fault %0d",
                 PreemptVictim, setup.victim.result.tile_count,
                 setup.victim.result.quad_count_min, setup.victim.result.quad_count_max,
                 PreemptPriority, setup.preemptor.result.tile_count,
                 setup.preemptor.result.fault_cause));

  reg_load(setup.image, '{setup.victim, setup.preemptor}, '{PreemptVictim, PreemptPriority});
  u_mem.clear_log();
  u_shader.clear_stats();
  preempt_watch_start(PreemptVictim, setup.save_base);
  if (rate != 0) begin
    render_write_list('{ctx_reg(PreemptVictim, REG_BURST), ctx_reg(PreemptVictim, REG_RATE)},
                      '{32'(burst), 32'(rate)});
    wait_cycles(8);
    preempt_bucket_start(rate, burst);
  end
  render_write_list('{ctx_reg(PreemptVictim, SAVE_BASE), ctx_reg(PreemptVictim, SAVE_SIZE),
                      ctx_reg(PreemptVictim, QUAD_QUOTA), ctx_reg(PreemptPriority, WEIGHT),
                      ctx_reg(PreemptPriority, PRIO_BURST)},
                    '{setup.save_base, SaveAreaBytes, 32'(victim_quota), 32'h8, 32'h1000});
  reg_program(PreemptPriority, setup.preemptor.ring, 32'h3, 1'b0);
  reg_program(PreemptVictim, setup.victim.ring, 32'h1, victim_doorbell);
endtask

// A context that faulted: cause, address and interrupt, with its targets out of the compare.
task automatic preempt_expect_fault(inout preempt_setup_t setup, input int unsigned ctx,
                                    input reg_ctx_t built, input fault_cause_e cause);
  render_expect_list('{ctx_reg(ctx, FAULT_CAUSE), ctx_reg(ctx, IRQ_STATUS)},
                     '{32'(cause), 32'h2}, '{32'hF, 32'h2});
  check(irq[ctx] === 1'b1, $sformatf("ctx %0d: irq_o low after its fault", ctx));
  foreach (built.scene.passes[p]) review_remove_target(setup.expected, built.scene.passes[p]);
endtask

// Context reset unless it has been done, then one pass of the recovery scene in its own heap,
// compared with the model.
task automatic preempt_recover(inout preempt_setup_t setup, input int unsigned ctx,
                               input int unsigned seed, input bit reset);
  render_target_t targets[$];
  bit ok;
  if (reset) ctx_reset(ctx, 100_000, ok);
  render_expect_list('{ctx_reg(ctx, FAULT_CAUSE), ctx_reg(ctx, IRQ_STATUS), ctx_reg(ctx, RING_TAIL),
                       ctx_reg(ctx, CTRL), ctx_reg(ctx, TILE_COUNT), ctx_reg(ctx, SAVE_BASE),
                       ctx_reg(ctx, SAVE_SIZE)},
                     '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, setup.save_base, SaveAreaBytes},
                     '{32'hF, 32'h3, 32'hFFFF, 32'h5, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                       32'hFFFF_FFFF});
  check(irq[ctx] === 1'b0, $sformatf("ctx %0d: irq_o high after its reset", ctx));
  check(u_mem.outstanding_reads(ctx) == 0 && u_mem.outstanding_writes(ctx) == 0,
        $sformatf("ctx %0d has bursts outstanding after its reset", ctx));
  fresh_pass_run(ctx, random_scene_pass(seed, 64, 64, 20, 1'b0), PreemptRecoveryOffset,
                 setup.expected, 200_000, $sformatf("%s ctx %0d after its reset", test_name, ctx),
                 targets);
  setup.targets = {setup.targets, targets};
endtask

// Budget and model timing. Read and write latencies are equal, and the stall percentage
// applies to W, R and B only.
task automatic preempt_timing(input longint unsigned budget, input int unsigned mem_min,
                              input int unsigned mem_max, input int unsigned backpressure,
                              input int unsigned shader_min, input int unsigned shader_max);
  set_budget(budget);
  u_mem.set_latency(mem_min, mem_max, mem_min, mem_max);
  u_mem.set_backpressure(0, backpressure, 0, backpressure, backpressure);
  u_shader.set_latency(shader_min, shader_max);
endtask

// Every save read back by the restores from clock 0 on, or with after_save set from the last
// save beat on, then the records, memory and texels against the model. Set one_restore where
// the test expects a single restore.
task automatic preempt_check_restored(const ref preempt_setup_t setup, input bit after_save,
                                      input bit one_restore);
  longint unsigned save_bytes;
  longint unsigned aw_first;
  longint unsigned beat_last;
  longint unsigned read_from;
  preempt_report(test_name, 1'b1);
  preempt_save_span(0, save_bytes, aw_first, beat_last);
  read_from = after_save ? beat_last : 0;
  check(preempt_read_bytes(read_from, cycle) == save_bytes,
        $sformatf("%0d save bytes, %0d read back by %s", save_bytes,
                  preempt_read_bytes(read_from, cycle), one_restore ? "the restore" : "restores"));
  foreach (preempt_records[i]) preempt_check_record(preempt_records[i],
                                                    setup.victim.scene.passes[0].tile_table);
  reg_compare(setup.expected, setup.targets, test_name);
  reg_texel_report();
endtask

// TESTS
// The victim's window ends inside its save area, 8 to 28 KiB in, so the save's first write
// past it faults with WIN_WRITE. A write request is at most 256 beats, so the faulting one
// starts no lower than that below the end of the window.
task automatic preempt_victim_fault(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  addr_t writable_end;
  logic [31:0] fault_addr;
  longint unsigned save_bytes;
  bit ok;

  preempt_timing(600_000, 10, 200, 10, 100, 600);
  victim_passes.push_back(preempt_victim_pass(501 + test_seed % 1000, 64, 64, 16, 1'b0));
  priority_passes.push_back(random_scene_pass(502, 64, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b0);
  writable_end = setup.save_base + addr_t'(4096 * tb_random(2, 7));
  note($sformatf("save area 0x%08h, writable up to 0x%08h", setup.save_base, writable_end));
  ctx_window(PreemptVictim, 0, region(PreemptVictim), writable_end - 1, 1'b1, 1'b1);
  ctx_window(PreemptVictim, 1, writable_end, region(PreemptVictim) + RegionSize - 1, 1'b1, 1'b0);
  ring_doorbell(PreemptVictim, setup.victim.ring.ring_head);

  preempt_ring(setup.preemptor.ring.ring_head, 800, 50, ok);
  wait_reg(ctx_reg(PreemptVictim, IRQ_STATUS), 32'h2, 32'h2, 100_000, ok);
  if (!ok) fail("victim: no fault reported");
  preempt_wait_released(PreemptVictim, 20_000, ok);
  ring_finish(PreemptPriority, setup.preemptor, 200_000);

  // The fault and the save up to it
  preempt_expect_fault(setup, PreemptVictim, setup.victim, FAULT_WIN_WRITE);
  read_reg(ctx_reg(PreemptVictim, FAULT_ADDR), fault_addr);
  check(fault_addr >= writable_end - 256 * AxiBeatBytes &&
        fault_addr < setup.save_base + SaveAreaBytes,
        $sformatf("FAULT_ADDR 0x%08h, the save area is writable up to 0x%08h", fault_addr,
                  writable_end));
  save_bytes = 0;
  foreach (preempt_saves[i]) save_bytes += preempt_saves[i].bytes;
  note($sformatf("FAULT_ADDR 0x%08h, %0d save bytes issued", fault_addr, save_bytes));
  check(save_bytes <= writable_end - setup.save_base,
        $sformatf("%0d save bytes issued, only %0d were writable", save_bytes,
                  writable_end - setup.save_base));
  preempt_report(test_name, 1'b0);
  reg_compare(setup.expected, setup.targets, $sformatf("%s before the reset", test_name));

  // Reset and a clean pass, with no restore of the broken save
  u_mem.clear_log();
  preempt_recover(setup, PreemptVictim, 503, 1'b1);
  check(preempt_read_bytes(0, cycle) == 0,
        $sformatf("%0d bytes of the faulted save were read back", preempt_read_bytes(0, cycle)));
  reg_texel_report();
  passed = (test_failures == 0);
endtask

// Write responses of the victim are held for 3,000 clocks once it is stopped, so its restore
// cannot start, and the context is reset as soon as the save's last beat is accepted.
task automatic preempt_victim_reset(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  longint unsigned stop_cycle;
  longint unsigned beat_last;
  longint unsigned reset_start;
  longint unsigned save_bytes;
  longint unsigned aw_first;
  bit reset_done;
  bit ok;

  preempt_timing(600_000, 10, 200, 10, 100, 600);
  victim_passes.push_back(preempt_victim_pass(511 + test_seed % 1000, 64, 64, 16, 1'b0));
  priority_passes.push_back(random_scene_pass(512, 64, 64, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  reset_done = 1'b0;
  preempt_ring(setup.preemptor.ring.ring_head, 800, 50, ok);
  if (ok) begin
    stop_cycle = preempt_stops[$].cycle;
    u_mem.set_id_latency(PreemptVictim, 0, 3000);
    preempt_wait_saved(stop_cycle, 20_000, beat_last, ok);
  end
  if (ok) begin
    check(preempt_read_bytes(stop_cycle, cycle) == 0,
          "the restore began before the write responses of the save returned");
    note($sformatf("save ended %0d clocks after the stop, context reset follows",
                   beat_last - stop_cycle));
    reset_start = cycle;
    ctx_reset(PreemptVictim, 100_000, reset_done);
    note($sformatf("context reset took %0d clocks", cycle - reset_start));
  end
  u_mem.set_id_latency(PreemptVictim, 0, 0);
  ring_finish(PreemptPriority, setup.preemptor, 200_000);
  preempt_report(test_name, 1'b1);
  preempt_save_span(0, save_bytes, aw_first, beat_last);
  check(save_bytes == SaveAreaBytes, $sformatf("%0d save bytes, one save of %0d expected",
                                               save_bytes, SaveAreaBytes));
  check(preempt_read_bytes(0, cycle) == 0, "the save was read back before the reset ended");
  foreach (setup.victim.scene.passes[p]) begin
    review_remove_target(setup.expected, setup.victim.scene.passes[p]);
  end
  reg_compare(setup.expected, setup.targets, $sformatf("%s before the victim's next pass",
                                                       test_name));

  // The next pass starts from a cleared state and never reads the discarded save
  preempt_recover(setup, PreemptVictim, 513, !reset_done);
  check(preempt_read_bytes(0, cycle) == 0,
        $sformatf("%0d bytes of the discarded save were read back",
                  preempt_read_bytes(0, cycle)));
  reg_texel_report();
  passed = (test_failures == 0);
endtask

// The priority pass has a bad second record in its only tile, so tile fetch faults it while
// the victim drains the stopped tile. Long shader latencies stretch the drain.
task automatic preempt_prio_fault(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  longint unsigned stop_cycle;
  longint unsigned beat_last;
  longint unsigned fault_cycle;
  bit ok;

  preempt_timing(600_000, 10, 150, 10, 600, 1500);
  victim_passes.push_back(preempt_victim_pass(521 + test_seed % 1000, 64, 64, 6, 1'b0));
  priority_passes.push_back(preempt_bad_pass());
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);
  check(setup.preemptor.result.fault_cause == FAULT_BAD_RECORD,
        "the priority pass does not fault with BAD_RECORD in the model");

  // The stop comes in tile 0, whose neighbour is still in PREPARE, so that its drop gives the
  // priority context a slot while the victim drains.
  preempt_skip_first = 1'b0;
  preempt_ring(setup.preemptor.ring.ring_head, 800, 50, ok);
  preempt_skip_first = 1'b1;
  stop_cycle = ok ? preempt_stops[$].cycle : cycle;
  fault_cycle = 0;
  while (fault_cycle == 0 && cycle - stop_cycle <= 50_000) begin
    @(posedge clk);
    if (irq[PreemptPriority] === 1'b1) fault_cycle = cycle;
  end
  check(fault_cycle != 0, "priority: no fault reported");
  preempt_wait_saved(stop_cycle, 50_000, beat_last, ok);
  if (ok && fault_cycle != 0) begin
    note($sformatf("priority fault %0d clocks after the stop, save ended %0d clocks after the stop",
                   fault_cycle - stop_cycle, beat_last - stop_cycle));
    check(fault_cycle < beat_last,
          "the priority context faulted after the victim's save, not during its drain or save");
  end

  // The priority context halted with the model's record, the victim restored and complete
  render_expect_list('{ctx_reg(PreemptPriority, FAULT_ADDR)},
                     '{setup.preemptor.result.fault_addr}, '{32'hFFFF_FFFF});
  preempt_expect_fault(setup, PreemptPriority, setup.preemptor, FAULT_BAD_RECORD);
  ring_finish(PreemptVictim, setup.victim, 300_000);
  preempt_check_restored(setup, 1'b1, 1'b1);
  passed = (test_failures == 0);
endtask

// Two priority passes, each rung while a victim tile with late depth is fed in RASTER. The
// victim renders the same pass twice, and each doorbell comes up to 800 clocks after tile 1 of
// its own victim pass enters RASTER beside tile 0. Tile 0 has sent its PRIM_END, so it is the
// tile stopped (Preemption), and at the start of a pass it still has many triangles queued.
// Later in a pass the tile beside the fed one can be a restore with nothing left, and its stop
// then saves nothing. The record check reads the streams of the first pass, which are those of
// the second as well.
task automatic preempt_late_z(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  bit ok;

  preempt_timing(800_000, 10, 200, 10, 50, 500);
  victim_passes.push_back(preempt_victim_pass(531 + test_seed % 1000, 128, 64, 8, 1'b1));
  victim_passes.push_back(victim_passes[0]);
  priority_passes.push_back(random_scene_pass(532, 64, 32, 20, 1'b0));
  priority_passes.push_back(random_scene_pass(533, 32, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  for (int round = 0; round < 2; round++) begin
    longint unsigned start;
    addr_t tile_table;
    tile_table = setup.victim.scene.passes[round].tile_table;

    // Tile 1 fed, tile 0 of the same pass still in RASTER
    start = cycle;
    ok = 1'b0;
    while (!ok && cycle - start <= 200_000) begin
      tile_job_t fed;
      tile_job_t other;
      @(posedge clk);
      fed = u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.raster_slot_o];
      other = u_dut.u_ctx_sched.slot_job_o[NumSlots - 1 - u_dut.u_ctx_sched.raster_slot_o];
      ok = preempt_victim_fed(PreemptVictim, 50) && fed.pass.tile_table == tile_table &&
           handover_job_tile(fed) == 1 && other.pass.tile_table == tile_table &&
           handover_job_tile(other) == 0 && !other.restore &&
           u_dut.u_ctx_sched.slot_state_o[NumSlots - 1 - u_dut.u_ctx_sched.raster_slot_o] ==
           SLOT_RASTER;
    end
    if (!ok) begin
      fail($sformatf("victim pass %0d: tile 1 was never fed beside tile 0 in RASTER", round));
      break;
    end
    wait_cycles(tb_random(0, 800));
    preempt_ring_now(round + 1, ok);
    wait_ring_tail(PreemptPriority, round + 1, 200_000, ok);
  end
  ring_finish(PreemptVictim, setup.victim, 400_000);
  render_check_context(PreemptPriority, setup.preemptor.ring, setup.preemptor.result, 1'b0);
  preempt_check_restored(setup, 1'b0, 1'b0);
  passed = (test_failures == 0);
endtask

// The victim runs at REG_RATE 0x400 (4 bytes per clock) with a 64-byte bucket, and the
// doorbell is rung once the bucket holds no tokens. At that rate the 33,024 bytes of the save
// alone would take 8,256 clocks, while Preemption allows C clocks (4,000 on the large build,
// 6,064 on the small) for drain, save and restore together at memory latencies below 400
// clocks. The bound checked is C from the stop to the last data beat of the save. The save
// leaves the bucket in debt by about its own size, and every later request must wait for
// tokens again.
localparam int unsigned PreemptSmallBucket = 64;
localparam int unsigned PreemptGrace = 8;  // clocks for the exempt window to close

task automatic preempt_save_regulated(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  longint unsigned stop_cycle;
  longint unsigned beat_last;
  longint unsigned start;
  longint unsigned next_burst;
  longint level_after;
  longint debt;
  bit ok;

  preempt_timing(600_000, 20, 200, 0, 50, 300);
  victim_passes.push_back(preempt_victim_pass(541 + test_seed % 1000, 64, 64, 12, 1'b0));
  victim_passes[0].depth_store = 1'b0;
  priority_passes.push_back(random_scene_pass(542, 32, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1, PreemptRateQuarter,
                PreemptSmallBucket);

  // Fed and out of tokens
  start = cycle;
  while (cycle - start < 200_000 &&
         !(preempt_victim_fed(PreemptVictim, 200) && preempt_bucket <= 0)) begin
    @(posedge clk);
  end
  check(preempt_bucket <= 0, "the victim's bucket never ran empty while it was fed");
  preempt_ring(setup.preemptor.ring.ring_head, 0, 200, ok);
  stop_cycle = ok ? preempt_stops[$].cycle : cycle;
  beat_last = cycle;
  level_after = 0;
  if (ok) preempt_wait_saved(stop_cycle, 30_000, beat_last, ok);
  preempt_untokened_from = beat_last + PreemptGrace;
  if (ok) begin
    wait_cycles(PreemptGrace);
    level_after = preempt_bucket;
    note($sformatf("bucket %0d bytes at the stop and %0d bytes after the save, save ended %0d clocks after the stop (bound %0d), %0d bursts issued without tokens meanwhile",
                   preempt_stops[$].bucket / 256, level_after / 256, beat_last - stop_cycle,
                   PreemptCostBound, preempt_untokened_early));
    check(beat_last - stop_cycle <= PreemptCostBound,
          $sformatf("drain and save took %0d clocks, over %0d", beat_last - stop_cycle,
                    PreemptCostBound));
    check(preempt_untokened_early != 0, "the save went out without a burst beyond the tokens");
    check(level_after < -256 * longint'(SaveAreaBytes / 2),
          $sformatf("the bucket holds %0d bytes after the save, not a debt of the save's size",
                    level_after / 256));
  end

  // Later requests wait for the debt
  ring_finish(PreemptVictim, setup.victim, 300_000);
  ring_finish(PreemptPriority, setup.preemptor, 100_000);
  next_burst = 0;
  foreach (u_mem.log_q[i]) begin
    if (int'(u_mem.log_q[i].id) == PreemptVictim && u_mem.log_q[i].cycle > beat_last) begin
      next_burst = u_mem.log_q[i].cycle;
      break;
    end
  end
  check(next_burst != 0, "the victim issued nothing after its save");
  debt = -level_after / 256;
  if (ok && next_burst != 0) begin
    note($sformatf("first victim burst after the save came %0d clocks later, with %0d bytes of debt",
                   next_burst - beat_last, debt));
    check(longint'(next_burst - beat_last) + 16 >= debt / 4,
          $sformatf("the victim issued a burst %0d clocks after the save with %0d bytes of debt at 4 bytes per clock",
                    next_burst - beat_last, debt));
  end
  check(preempt_untokened_late == 0,
        $sformatf("%0d victim bursts went out without tokens after the save",
                  preempt_untokened_late));
  preempt_check_restored(setup, 1'b0, 1'b1);
  passed = (test_failures == 0);
endtask

// HIZ BOUNDS OF THE SAVE RECORD
// Each 8x8 block of the victim's 64x64 target is drawn only by its own rectangles, at depths
// from a band of its own, with depth functions that raise and lower the stored depth on the
// early and the late path. The clear depth is 0. The bounds of every block in a save record
// must lie inside the depths the block has held since its clear, which the model gives by
// drawing the tile up to the record's cut, the cut triangle whole. The record numbers its
// blocks by quad_block, so the two sides are compared sorted: the k-th highest maximum of
// the record may not exceed the k-th highest of the model, and the k-th lowest minimum may
// not fall below the k-th lowest of the model.
localparam int unsigned HizBand = 32'h4_0000;  // depths of one block
localparam int unsigned HizInset = 16;         // 1/16 pixel, inside every sample

function automatic chr_scene_pkg::scene_pass_t hiz_victim_pass(input int unsigned seed,
                                                               input int unsigned layers);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h4112);
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed;
  pass.clear_depth = 24'h0;

  // Depth states: always, raise only, lower only, late with discards
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF40_2010, CMP_ALWAYS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF10_4020, CMP_GREATER, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_1040, CMP_LESS, 1'b1));
  state = chr_scene_pkg::state_depth(32'h5A30_5070, CMP_GEQUAL, 1'b1);
  state.shader.program_id = ProgDiscard;
  state.shader.discards = 1'b1;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(32'hFF70_3050, CMP_ALWAYS, 1'b1);
  state.shader.early_z_off = 1'b1;
  pass.states.push_back(state);

  for (int unsigned layer = 0; layer < layers; layer++) begin
    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < 2; tx++) begin
        for (int block = 0; block < 16; block++) begin
          int x;
          int y;
          int unsigned band;
          int unsigned z;
          x = 32 * tx + 8 * (block % 4);
          y = 32 * ty + 8 * (block / 4);
          band = 16 * (2 * ty + tx) + block;
          z = band * HizBand + rng_range(rng, 32'h1000, HizBand - 32'h1000);
          chr_scene_pkg::add_triangle(pass, render_tri(256 * x + HizInset, 256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * (y + 8) - HizInset, z,
                                                       layer % 5));
          chr_scene_pkg::add_triangle(pass, render_tri(256 * x + HizInset, 256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * (y + 8) - HizInset,
                                                       256 * x + HizInset,
                                                       256 * (y + 8) - HizInset, z,
                                                       layer % 5));
        end
      end
    end
  end
  return pass;
endfunction

// Sorts 16 depths, highest first or lowest first.
function automatic void hiz_sort(inout logic [23:0] values[16], input bit descending);
  for (int i = 1; i < 16; i++) begin
    for (int j = i; j > 0; j--) begin
      if (descending ? values[j] > values[j-1] : values[j] < values[j-1]) begin
        logic [23:0] swap;
        swap = values[j];
        values[j] = values[j-1];
        values[j-1] = swap;
      end
    end
  end
endfunction

// The bounds of one record against the model's spans of its tile at its cut.
task automatic hiz_check_record(const ref preempt_setup_t setup, input preempt_record_t record,
                                input pass_t pass, output int unsigned widened);
  chr_ref_pkg::image_t image;
  logic [23:0] span_lo[16];
  logic [23:0] span_hi[16];
  logic [23:0] saved_lo[16];
  logic [23:0] saved_hi[16];
  image = setup.image;
  widened = 0;
  if (!chr_ref_pkg::tile_depth_span(image, pass, record.cut.tile, record.cut.resume.rec, span_lo,
                                    span_hi)) begin
    fail($sformatf("the model faults on tile %0d up to record %0d", record.cut.tile,
                   record.cut.resume.rec));
    return;
  end
  for (int b = 0; b < 16; b++) begin
    saved_lo[b] = record.words[24+2*b][23:0];
    saved_hi[b] = record.words[25+2*b][23:0];
  end
  hiz_sort(span_hi, 1'b1);
  hiz_sort(saved_hi, 1'b1);
  hiz_sort(span_lo, 1'b0);
  hiz_sort(saved_lo, 1'b0);
  for (int k = 0; k < 16; k++) begin
    if (saved_hi[k] > span_hi[k] || saved_lo[k] < span_lo[k]) begin
      widened++;
      if (widened <= 4) begin
        $display("[%0t] %s: tile %0d cut at record %0d: rank %0d saved bounds 0x%06h to 0x%06h, the model's block spans reach 0x%06h and 0x%06h",
                 $time, test_name, record.cut.tile, record.cut.resume.rec, k, saved_lo[k],
                 saved_hi[k], span_lo[k], span_hi[k]);
      end
    end
  end
endtask

task automatic preempt_hiz_record(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  logic [31:0] words[16];
  pass_t pass;
  int unsigned widened;
  int unsigned total;
  bit ok;

  preempt_timing(800_000, 10, 200, 10, 50, 500);
  victim_passes.push_back(hiz_victim_pass(551 + test_seed % 1000, 16));
  priority_passes.push_back(random_scene_pass(552, 64, 32, 20, 1'b0));
  priority_passes.push_back(random_scene_pass(553, 32, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  // Each doorbell once the fed victim tile has rasterized some of its blocks
  for (int round = 0; round < 2; round++) begin
    longint unsigned start;
    int unsigned slot;
    int unsigned blocks;
    preempt_wait_fed(PreemptVictim, 50, 200_000, ok);
    if (!ok) break;
    slot = u_dut.u_ctx_sched.raster_slot_o;
    blocks = tb_random(24, 300);
    start = cycle;
    while (preempt_blocks[slot] < blocks && cycle - start < 50_000) @(posedge clk);
    note($sformatf("round %0d: doorbell after %0d blocks of slot %0d", round, preempt_blocks[slot],
                   slot));
    preempt_ring_now(round + 1, ok);
    wait_ring_tail(PreemptPriority, round + 1, 200_000, ok);
  end
  ring_finish(PreemptVictim, setup.victim, 400_000);
  render_check_context(PreemptPriority, setup.preemptor.ring, setup.preemptor.result, 1'b0);
  preempt_check_restored(setup, 1'b0, 1'b0);

  chr_ref_pkg::image_read_record(setup.image, setup.victim.ring.ring_base +
                                 addr_t'(64 * setup.victim.ring.ring_tail), words);
  check(chr_ref_pkg::pass_decode(words, PreemptVictim, pass), "the victim's pass does not decode");
  total = 0;
  foreach (preempt_records[i]) begin
    hiz_check_record(setup, preempt_records[i], pass, widened);
    total += widened;
  end
  note($sformatf("%0d save records read back, %0d block bounds outside the model's spans",
                 preempt_records.size(), total));
  check(preempt_records.size() != 0, "no save record was read back");
  check(total == 0, $sformatf("%0d HiZ bounds in the save records lie outside the depths their blocks held",
                              total));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_err_test_names(output string names[$]);
  names = '{
    "preempt_victim_fault",
    "preempt_victim_reset",
    "preempt_prio_fault",
    "preempt_late_z",
    "preempt_hiz_record",
    "save_regulated"
  };
endtask

task automatic run_preempt_err_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "preempt_victim_fault": preempt_victim_fault(passed);
    "preempt_victim_reset": preempt_victim_reset(passed);
    "preempt_prio_fault": preempt_prio_fault(passed);
    "preempt_late_z": preempt_late_z(passed);
    "preempt_hiz_record": preempt_hiz_record(passed);
    "save_regulated": preempt_save_regulated(passed);
    default: found = 1'b0;
  endcase
  preempt_watch = 1'b0;
  preempt_skip_first = 1'b1;
  render_texel_check = 1'b0;
  u_mem.clear_latency_overrides();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
