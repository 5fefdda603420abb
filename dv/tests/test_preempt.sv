// PREEMPTION TESTS
// Context 0 is the victim and context 1 the priority context on both builds. The expected
// images are the model's images of both scenes rendered without preemption. Slot states and
// jobs come from the ports of chr_ctx_sched, saves and restores from the memory bus, and each
// test requires the preemption it is about to have happened.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned PreVictim = 0;
localparam int unsigned PrePriority = 1;
localparam logic [31:0] PreSaveSize = 32'(SaveAreaBytes);
// C of Preemption, clocks per block of victim triangles: drain and waiting, then the save and
// the restore at one beat per clock
localparam longint unsigned PreBlockCost = 1_936 + 2 * SaveAreaBytes / AxiBeatBytes;
localparam int unsigned PreBackFaces = 4;  // culled copies of each preempt_frequent triangle

typedef struct {
  longint unsigned cycle;
  int unsigned     slot;
  int unsigned     ctx;
  int unsigned     index;
  bit              restore;
  slot_state_e     state;     // state of the slot at a preempt pulse
  int unsigned     tex_open;  // texture requests of the context in flight at that clock
} pre_event_t;

typedef struct {
  addr_t           addr;
  int unsigned     len;
  longint unsigned issued;
  longint unsigned answered;  // 0 while the response is outstanding
} pre_write_t;

// A victim job that its context's next grants owe: a dropped tile, or the saved tile.
typedef struct {
  addr_t       pass_key;  // tile table of the pass
  int unsigned index;
  bit          restore;
} pre_owed_t;

typedef struct {
  addr_t           addr;
  int unsigned     len;
  int unsigned     beat;
  longint unsigned issued;
} pre_read_t;

// A load request of the victim at the tile buffer's read client of the memory port.
typedef struct {
  addr_t           addr;
  int unsigned     len;
  longint unsigned offered;   // first clock it was presented
  longint unsigned accepted;
} pre_load_req_t;

// SLOT AND BUS MONITOR
bit              pre_watch;
bit              pre_trace;         // +preempt_trace prints every slot event
addr_t           pre_save_base;
addr_t           pre_load_first;    // victim target bytes whose late read beats are counted
addr_t           pre_load_last;
slot_state_e     pre_state_q [NumSlots];
tile_job_t       pre_job_q [NumSlots];
pre_event_t      pre_grants[$];     // entries into PREPARE
pre_event_t      pre_drops[$];      // PREPARE to FREE
pre_load_req_t   pre_load_reqs[$];
bit              pre_load_offered;
longint unsigned pre_load_offer_from;
pre_event_t      pre_rasters[$];    // entries into RASTER
pre_event_t      pre_preempts[$];   // preempt pulses of chr_ctx_sched
pre_write_t      pre_save_writes[$];
int              pre_aw_open [NumContexts][$];  // index into pre_save_writes, or -1
pre_read_t       pre_ar_open [NumContexts][$];
int unsigned     pre_saves;           // victim record writes
int unsigned     pre_restores;        // victim restore jobs entering RASTER
int unsigned     pre_restore_reads;   // victim read bursts in its save area
int unsigned     pre_order_errors;    // restore reads issued with a save write unanswered
int unsigned     pre_double_saves;    // a save started while another was not restored
int unsigned     pre_late_beats;      // victim load beats returned after a drop of its tile
int unsigned     pre_tex_open [NumContexts];
int unsigned     pre_tex_owner [NumTexUnits][logic [TexTagWidth-1:0]];
bit              pre_ar_stalled_q;
longint unsigned pre_last_drop;
pre_owed_t       pre_owed[$];
pre_owed_t       pre_repaid[$];             // owed jobs granted again, protected at PREPARE
int unsigned     pre_early_restores;        // restores granted before their save was issued
bit              pre_protected [NumSlots];  // re-granted, no 8x8 block rasterized yet
int unsigned     pre_grant_errors;          // a victim grant that skipped an owed job
int unsigned     pre_protect_errors;        // a protected tile preempted again
tile_job_t       pre_waiting [NumSlots];    // victim next tile sent to tile fetch for a busy slot
bit              pre_waiting_valid [NumSlots];
tile_job_t       pre_moving;                // waiting tile of a slot pulsed in DRAIN or STORE
int unsigned     pre_moving_slot;
bit              pre_moving_valid;
int unsigned     pre_moves;
int unsigned     pre_takebacks;             // waiting victim tiles taken back, not sent again

// Stops of victim tiles in RASTER whose PRIM_END has left tile fetch. Preemption allows such a
// stop only while the tile has no next tile and its context owes no tile, and requires it then.
bit              pre_end_out [NumSlots];    // PRIM_END of the slot's tile has left tile fetch
bit              pre_stopped [NumSlots];    // a pulse reached the slot's tile in RASTER
bit              pre_restarted [NumSlots];  // restarted tile, protected until its raster_done
pre_owed_t       pre_restart_due[$];        // tiles released by a discarding store, not yet granted
bit              pre_restart_job [NumSlots];  // the slot's job is a restart, until FREE
int unsigned     pre_double_restarts;        // discarding stores of a restarted tile
int unsigned     pre_wrong_stops;           // stopped with a next tile or a tile owed
int unsigned     pre_rule_stops;            // stopped with neither
int unsigned     pre_next_chances;          // preemptions beside a late tile with a next tile
int unsigned     pre_stop_chances;          // preemptions that found a late tile to stop
int unsigned     pre_missed_stops;          // ... and left it running
longint unsigned pre_stop_due [NumSlots];   // clock by which the found tile must be stopped
longint unsigned pre_chance_last;           // clock of the last preemption looked at

task automatic pre_watch_start(input addr_t save_base, input addr_t load_first,
                               input addr_t load_last);
  for (int s = 0; s < NumSlots; s++) begin
    pre_state_q[s] = SLOT_FREE;
    pre_job_q[s] = '0;
    pre_protected[s] = 1'b0;
    pre_waiting_valid[s] = 1'b0;
  end
  pre_moving_valid = 1'b0;
  pre_moves = 0;
  pre_takebacks = 0;
  for (int s = 0; s < NumSlots; s++) begin
    pre_end_out[s] = 1'b0;
    pre_stopped[s] = 1'b0;
    pre_restarted[s] = 1'b0;
    pre_stop_due[s] = 0;
  end
  pre_restart_due.delete();
  for (int s = 0; s < NumSlots; s++) pre_restart_job[s] = 1'b0;
  pre_double_restarts = 0;
  pre_wrong_stops = 0;
  pre_rule_stops = 0;
  pre_next_chances = 0;
  pre_stop_chances = 0;
  pre_missed_stops = 0;
  pre_chance_last = 0;
  pre_owed.delete();
  pre_repaid.delete();
  pre_early_restores = 0;
  pre_grant_errors = 0;
  pre_protect_errors = 0;
  for (int c = 0; c < NumContexts; c++) begin
    pre_aw_open[c].delete();
    pre_ar_open[c].delete();
    pre_tex_open[c] = 0;
  end
  for (int unit = 0; unit < NumTexUnits; unit++) pre_tex_owner[unit].delete();
  pre_grants.delete();
  pre_drops.delete();
  pre_load_reqs.delete();
  pre_load_offered = 1'b0;
  pre_rasters.delete();
  pre_preempts.delete();
  pre_save_writes.delete();
  pre_saves = 0;
  pre_restores = 0;
  pre_restore_reads = 0;
  pre_order_errors = 0;
  pre_double_saves = 0;
  pre_late_beats = 0;
  pre_ar_stalled_q = 1'b0;
  pre_last_drop = 0;
  pre_trace = $test$plusargs("preempt_trace");
  pre_save_base = save_base;
  pre_load_first = load_first;
  pre_load_last = load_last;
  pre_watch = 1'b1;
endtask

function automatic bit pre_touches(input addr_t addr, input int unsigned len, input addr_t first,
                                   input addr_t last);
  return addr <= last && addr + addr_t'((len + 1) * AxiBeatBytes - 1) >= first;
endfunction

function automatic bit pre_in_save(input addr_t addr, input int unsigned len);
  return pre_touches(addr, len, pre_save_base, pre_save_base + PreSaveSize - 1);
endfunction

function automatic bit pre_owed_restore();
  foreach (pre_owed[i]) if (pre_owed[i].restore) return 1'b1;
  return 1'b0;
endfunction

// A victim grant must take an owed job first, if any: the restore of the saved tile or a
// dropped tile, which is then protected.
function automatic void pre_check_grant(input tile_job_t job);
  int match;
  match = -1;
  foreach (pre_owed[i]) begin
    if (match < 0 && pre_owed[i].restore == job.restore &&
        (job.restore ||
         (pre_owed[i].pass_key == job.pass.tile_table && pre_owed[i].index == int'(job.index)))) begin
      match = i;
    end
  end
  if (match < 0 && job.restore && !pre_owed_restore()) begin
    // Granted before its save was issued, which is allowed, so the save repays it
    pre_early_restores++;
    match = -2;
  end
  if (match != -1) begin
    pre_owed_t repaid;
    repaid.pass_key = job.pass.tile_table;
    repaid.index = job.index;
    repaid.restore = job.restore;
    pre_repaid.push_back(repaid);
    if (match >= 0) pre_owed.delete(match);
  end else if (pre_owed.size() != 0) begin
    pre_grant_errors++;
    if (pre_grant_errors <= 4) begin
      $display("[%0t] %s: victim tile %0d (restore %0d) granted with %0d owed jobs first",
               $time, test_name, job.index, job.restore, pre_owed.size());
      foreach (pre_owed[i]) begin
        $display("[%0t] %s: owed: pass %08h tile %0d restore %0d", $time, test_name,
                 pre_owed[i].pass_key, pre_owed[i].index, pre_owed[i].restore);
      end
    end
  end
endfunction

function automatic bit pre_same_job(input tile_job_t first, input tile_job_t second);
  return first.pass.tile_table == second.pass.tile_table && first.index == second.index &&
         first.restore == second.restore;
endfunction

// A moved tile that was not sent again was taken back, so its next grant owes it.
function automatic void pre_owe_moving();
  pre_owed_t owed;
  owed.pass_key = pre_moving.pass.tile_table;
  owed.index = pre_moving.index;
  owed.restore = pre_moving.restore;
  pre_owed.push_back(owed);
  pre_moving_valid = 1'b0;
  pre_takebacks++;
endfunction

function automatic pre_event_t pre_event(input int unsigned slot, input tile_job_t job);
  pre_event_t item;
  item.cycle = cycle;
  item.slot = slot;
  item.ctx = int'(job.pass.ctx);
  item.index = int'(job.index);
  item.restore = job.restore;
  item.state = SLOT_FREE;
  item.tex_open = pre_tex_open[job.pass.ctx];
  return item;
endfunction

// STOPS AFTER PRIM_END
typedef enum int unsigned {
  PRE_LATE_NONE,  // no victim tile in RASTER after its PRIM_END
  PRE_LATE_NEXT,  // its next tile waits for the slot
  PRE_LATE_OWED,  // its context owes a dropped, saved, restarted or taken-back tile
  PRE_LATE_FREE   // neither, so a preemption stops it
} pre_late_e;

function automatic pre_late_e pre_late_kind(input int unsigned slot);
  if (pre_state_q[slot] != SLOT_RASTER || int'(pre_job_q[slot].pass.ctx) != PreVictim ||
      !pre_end_out[slot]) begin
    return PRE_LATE_NONE;
  end
  if (pre_waiting_valid[slot] && int'(pre_waiting[slot].pass.ctx) == PreVictim) return PRE_LATE_NEXT;
  if (pre_owed.size() != 0) return PRE_LATE_OWED;
  return PRE_LATE_FREE;
endfunction

// A stop that Preemption requires of the slot's tile now. A tile of the context stopped in the
// other slot, or a waiting tile just taken back, will be owed, and the order of the two stops
// is free, so either excuses this one.
function automatic bit pre_stop_required(input int unsigned slot);
  if (pre_late_kind(slot) != PRE_LATE_FREE || pre_stopped[slot] || pre_protected[slot] ||
      pre_restarted[slot] || pre_moving_valid) begin
    return 1'b0;
  end
  for (int s = 0; s < NumSlots; s++) begin
    if (s != int'(slot) && pre_stopped[s] && int'(pre_job_q[s].pass.ctx) == PreVictim) return 1'b0;
  end
  return 1'b1;
endfunction

// A protected tile that waits in PREPARE for an older pass of its context has loaded nothing
// and may be dropped again (Preemption). The pass order is the scheduler's own.
function automatic bit pre_blocked_prepare(input int slot);
  return pre_state_q[slot] == SLOT_PREPARE &&
         u_dut.u_ctx_sched.seq[slot] != u_dut.u_ctx_sched.old_seq[u_dut.u_ctx_sched.slot_ctx[slot]];
endfunction

always @(posedge clk) begin
  if (rst_n && pre_watch) begin
    // Slot states and jobs
    for (int s = 0; s < NumSlots; s++) begin
      slot_state_e state;
      tile_job_t job;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
      job = u_dut.u_ctx_sched.slot_job_o[s];
      if (state != pre_state_q[s]) begin
        if (pre_trace) begin
          $display("[%0t] slot %0d %s -> %s: ctx %0d pass %08h tile %0d restore %0d", $time, s,
                   pre_state_q[s].name(), state.name(), job.pass.ctx, job.pass.tile_table,
                   job.index, job.restore);
        end
        if (pre_state_q[s] == SLOT_PREPARE && state == SLOT_FREE) begin
          pre_drops.push_back(pre_event(s, pre_job_q[s]));
          if (int'(pre_job_q[s].pass.ctx) == PreVictim) begin
            pre_owed_t owed;
            owed.pass_key = pre_job_q[s].pass.tile_table;
            owed.index = pre_job_q[s].index;
            owed.restore = pre_job_q[s].restore;
            pre_owed.push_back(owed);
            pre_last_drop = cycle;
          end
          pre_protected[s] = 1'b0;
          if (pre_restarted[s]) begin
            pre_owed_t due;
            due.pass_key = pre_job_q[s].pass.tile_table;
            due.index = pre_job_q[s].index;
            due.restore = 1'b0;
            pre_restart_due.push_back(due);
          end
        end
        if (state == SLOT_PREPARE) begin
          pre_restarted[s] = 1'b0;
          if (int'(job.pass.ctx) == PreVictim && !job.restore) begin
            foreach (pre_restart_due[i]) begin
              if (pre_restart_due[i].pass_key == job.pass.tile_table &&
                  pre_restart_due[i].index == int'(job.index)) begin
                pre_restarted[s] = 1'b1;
                pre_restart_due.delete(i);
                break;
              end
            end
          end
          pre_restart_job[s] = pre_restarted[s];
          pre_waiting_valid[s] = 1'b0;
          pre_grants.push_back(pre_event(s, job));
          pre_protected[s] = 1'b0;
          foreach (pre_repaid[i]) begin
            if (int'(job.pass.ctx) == PreVictim && pre_repaid[i].restore == job.restore &&
                (job.restore || (pre_repaid[i].pass_key == job.pass.tile_table &&
                                 pre_repaid[i].index == int'(job.index)))) begin
              pre_protected[s] = 1'b1;
              pre_repaid.delete(i);
              break;
            end
          end
        end
        if (state == SLOT_RASTER) begin
          pre_rasters.push_back(pre_event(s, job));
          if (int'(job.pass.ctx) == PreVictim && job.restore) pre_restores++;
        end
      end
      if (state != SLOT_RASTER) pre_end_out[s] = 1'b0;
      if (state == SLOT_FREE || state == SLOT_PREPARE) pre_stopped[s] = 1'b0;
      if (state == SLOT_FREE) pre_restart_job[s] = 1'b0;
      if (state != SLOT_PREPARE && state != SLOT_RASTER) pre_restarted[s] = 1'b0;
      pre_state_q[s] = state;
      pre_job_q[s] = job;
    end
    // Grants in their order, as jobs sent to tile fetch: a slot still in DRAIN or STORE can be
    // granted its next tile before it shows PREPARE. A waiting next tile that moves to the
    // other slot is sent again right after the pulse on its old slot. That is no new grant, and
    // the moved tile is protected like a dropped one.
    if (u_dut.u_ctx_sched.fetch_job_valid_o && u_dut.u_ctx_sched.fetch_job_ready_i &&
        int'(u_dut.u_ctx_sched.fetch_job_o.pass.ctx) == PreVictim) begin
      tile_job_t job;
      bit moved;
      job = u_dut.u_ctx_sched.fetch_job_o;
      moved = 1'b0;
      if (pre_moving_valid) begin
        if (pre_same_job(job, pre_moving) && int'(job.slot) != pre_moving_slot) begin
          pre_owed_t repaid;
          moved = 1'b1;
          pre_moves++;
          pre_moving_valid = 1'b0;
          repaid.pass_key = job.pass.tile_table;
          repaid.index = job.index;
          repaid.restore = job.restore;
          pre_repaid.push_back(repaid);
        end else begin
          pre_owe_moving();
        end
      end
      if (pre_trace) begin
        $display("[%0t] %s: ctx 0 tile %0d restore %0d slot %0d", $time,
                 moved ? "move" : "grant", job.index, job.restore, job.slot);
      end
      if (!moved) pre_check_grant(job);
      if (pre_state_q[job.slot] == SLOT_RASTER || pre_state_q[job.slot] == SLOT_DRAIN ||
          pre_state_q[job.slot] == SLOT_STORE) begin
        pre_waiting[job.slot] = job;
        pre_waiting_valid[job.slot] = 1'b1;
      end
    end
    // A priority tile granted while no slot is free never goes to a slot whose tile can still
    // be stopped for it, which is stopped first. The pulse is looked for over a few clocks.
    if (u_dut.u_ctx_sched.fetch_job_valid_o && u_dut.u_ctx_sched.fetch_job_ready_i &&
        int'(u_dut.u_ctx_sched.fetch_job_o.pass.ctx) != PreVictim) begin
      bit busy;
      busy = 1'b1;
      for (int s = 0; s < NumSlots; s++) if (pre_state_q[s] == SLOT_FREE) busy = 1'b0;
      if (busy) begin
        int unsigned slot;
        slot = int'(u_dut.u_ctx_sched.fetch_job_o.slot);
        for (int s = 0; s < NumSlots; s++) begin
          if (pre_late_kind(s) == PRE_LATE_NEXT && !pre_stopped[s]) pre_next_chances++;
        end
        if (pre_stop_required(slot) && pre_stop_due[slot] == 0) pre_stop_due[slot] = cycle + 16;
      end
    end
    if (u_dut.u_ctx_sched.store_valid_o && u_dut.u_ctx_sched.store_ready_i &&
        u_dut.u_ctx_sched.store_save_o) begin
      pre_owed_t owed;
      owed.pass_key = '0;
      owed.index = 0;
      owed.restore = 1'b1;
      if (pre_early_restores != 0) pre_early_restores--;
      else pre_owed.push_back(owed);
      if (pre_trace) $display("[%0t] save store issued", $time);
    end
    // A discarding store of a context that is not halted releases a stopped tile that has no
    // save area, and the tile is owed from its start.
    if (u_dut.u_ctx_sched.store_valid_o && u_dut.u_ctx_sched.store_ready_i &&
        u_dut.u_ctx_sched.store_discard_o &&
        int'(u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.store_o].pass.ctx) == PreVictim &&
        !u_dut.u_ctx_sched.ctx_halt_o[PreVictim]) begin
      pre_owed_t owed;
      owed.pass_key = u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.store_o].pass.tile_table;
      owed.index = u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.store_o].index;
      owed.restore = 1'b0;
      pre_owed.push_back(owed);
      pre_restart_due.push_back(owed);
      if (pre_restart_job[u_dut.u_ctx_sched.store_o]) begin
        pre_double_restarts++;
        $display("[%0t] %s: victim tile %0d released for a restart a second time", $time, test_name,
                 u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.store_o].index);
      end
      if (pre_trace) $display("[%0t] restart store issued", $time);
    end
    if (u_dut.u_ctx_sched.raster_block_i) pre_protected[u_dut.u_ctx_sched.raster_block_slot_i] = 1'b0;
    if (u_dut.u_ctx_sched.preempt_valid_o) begin
      pre_event_t item;
      int unsigned slot;
      slot = int'(u_dut.u_ctx_sched.preempt_slot_o);
      if (pre_trace) begin
        $display("[%0t] preempt pulse slot %0d in %s, protected %0d", $time, slot,
                 pre_state_q[slot].name(), pre_protected[slot]);
      end
      // Classified before the pulse takes effect in the monitor
      for (int s = 0; s < NumSlots; s++) begin
        if (pre_late_kind(s) == PRE_LATE_NEXT && !pre_stopped[s]) pre_next_chances++;
      end
      if (pre_state_q[slot] == SLOT_RASTER && !pre_stopped[slot]) begin
        pre_late_e kind;
        kind = pre_late_kind(slot);
        if (kind == PRE_LATE_FREE) pre_rule_stops++;
        if (kind == PRE_LATE_NEXT || kind == PRE_LATE_OWED) begin
          pre_wrong_stops++;
          if (pre_wrong_stops <= 4) begin
            $display("[%0t] %s: victim tile %0d in slot %0d stopped after its PRIM_END, %s",
                     $time, test_name, pre_job_q[slot].index, slot,
                     (kind == PRE_LATE_NEXT) ? "with its next tile waiting" : "with a tile of its context owed");
          end
        end
      end
      if (pre_state_q[slot] == SLOT_RASTER) pre_stopped[slot] = 1'b1;
      // A pulse for a slot in DRAIN or STORE moves the next tile waiting for it to the other slot
      if (pre_state_q[slot] == SLOT_DRAIN || pre_state_q[slot] == SLOT_STORE) begin
        if (pre_moving_valid) pre_owe_moving();
        if (pre_waiting_valid[slot] && int'(pre_waiting[slot].pass.ctx) == PreVictim) begin
          pre_moving = pre_waiting[slot];
          pre_moving_slot = slot;
          pre_moving_valid = 1'b1;
        end
        pre_waiting_valid[slot] = 1'b0;
      end else if (pre_protected[slot] && !pre_blocked_prepare(slot)) begin
        pre_protect_errors++;
        if (pre_protect_errors <= 4) begin
          $display("[%0t] %s: slot %0d preempted again before its tile rasterized a block",
                   $time, test_name, slot);
        end
      end
      item = pre_event(slot, u_dut.u_ctx_sched.slot_job_o[slot]);
      item.state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[slot]);
      pre_preempts.push_back(item);
    end

    // Victim load requests at the tile buffer's read client, from their first offer. The
    // client keeps a request until it is accepted, and an offer of another context in between
    // leaves the victim's pending.
    if (u_dut.u_mem_port.rd_req_valid_i[RdTileBuf] &&
        int'(u_dut.u_mem_port.rd_req_i[RdTileBuf].ctx) == PreVictim) begin
      if (!pre_load_offered) pre_load_offer_from = cycle;
      pre_load_offered = 1'b1;
      if (u_dut.u_mem_port.rd_req_ready_o[RdTileBuf]) begin
        pre_load_req_t request;
        request.addr = u_dut.u_mem_port.rd_req_i[RdTileBuf].addr;
        request.len = u_dut.u_mem_port.rd_req_i[RdTileBuf].len;
        request.offered = pre_load_offer_from;
        request.accepted = cycle;
        pre_load_reqs.push_back(request);
        pre_load_offered = 1'b0;
      end
    end

    // Texture requests in flight per context, at the top ports
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit] && pre_tex_owner[unit].exists(tex_rsp[unit].tag)) begin
        pre_tex_open[pre_tex_owner[unit][tex_rsp[unit].tag]]--;
        pre_tex_owner[unit].delete(tex_rsp[unit].tag);
      end
      if (tex_req_take[unit]) begin
        pre_tex_open[tex_req[unit].ctx]++;
        pre_tex_owner[unit][tex_req[unit].tag] = tex_req[unit].ctx;
      end
    end

    // A restore read is checked in its first clock on AR, before this clock's responses
    if (m_axi_arvalid && !pre_ar_stalled_q && int'(m_axi_arid) == PreVictim &&
        pre_in_save(m_axi_araddr, m_axi_arlen)) begin
      foreach (pre_save_writes[i]) begin
        if (pre_save_writes[i].answered == 0 && pre_save_writes[i].issued < cycle) begin
          pre_order_errors++;
          if (pre_order_errors <= 4) begin
            $display("[%0t] %s: restore read at %08h issued while the save write at %08h (AW in clock %0d) has no response",
                     $time, test_name, m_axi_araddr, pre_save_writes[i].addr,
                     pre_save_writes[i].issued);
          end
          break;
        end
      end
    end
    pre_ar_stalled_q = m_axi_arvalid && !m_axi_arready;

    // Tiles found stoppable at a priority grant, and PRIM_END after this clock's pulses
    for (int s = 0; s < NumSlots; s++) begin
      if (pre_stop_due[s] != 0 && cycle >= pre_stop_due[s]) begin
        if (pre_stop_required(s)) begin
          pre_missed_stops++;
          if (pre_missed_stops <= 4) begin
            $display("[%0t] %s: victim tile %0d in slot %0d after its PRIM_END, with no next tile and no tile owed, was not stopped for the priority tile sent to its slot",
                     $time, test_name, pre_job_q[s].index, s);
          end
        end
        pre_stop_due[s] = 0;
      end
      if (pre_stopped[s]) pre_stop_due[s] = 0;
    end
    if (u_dut.u_ctx_sched.fetch_done_i) pre_end_out[u_dut.u_ctx_sched.fetch_done_slot_i] = 1'b1;

    // Write bursts and their responses
    if (m_axi_bvalid && m_axi_bready && pre_aw_open[m_axi_bid].size() != 0) begin
      int index;
      index = pre_aw_open[m_axi_bid].pop_front();
      if (index >= 0) pre_save_writes[index].answered = cycle;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      if (int'(m_axi_awid) == PreVictim && pre_in_save(m_axi_awaddr, m_axi_awlen)) begin
        pre_write_t write;
        write.addr = m_axi_awaddr;
        write.len = m_axi_awlen;
        write.issued = cycle;
        write.answered = 0;
        pre_aw_open[m_axi_awid].push_back(pre_save_writes.size());
        pre_save_writes.push_back(write);
        if (m_axi_awaddr == pre_save_base + SaveRecordOffset) begin
          if (pre_saves != pre_restores) pre_double_saves++;
          pre_saves++;
        end
      end else begin
        pre_aw_open[m_axi_awid].push_back(-1);
      end
    end

    // Read bursts and the victim's load beats that arrive after a drop
    if (m_axi_rvalid && m_axi_rready && pre_ar_open[m_axi_rid].size() != 0) begin
      addr_t beat_addr;
      beat_addr = pre_ar_open[m_axi_rid][0].addr +
                  addr_t'(pre_ar_open[m_axi_rid][0].beat * AxiBeatBytes);
      if (int'(m_axi_rid) == PreVictim && pre_last_drop != 0 &&
          pre_ar_open[m_axi_rid][0].issued < pre_last_drop &&
          beat_addr >= pre_load_first && beat_addr <= pre_load_last) begin
        pre_late_beats++;
      end
      pre_ar_open[m_axi_rid][0].beat++;
      if (m_axi_rlast) void'(pre_ar_open[m_axi_rid].pop_front());
    end
    if (m_axi_arvalid && m_axi_arready) begin
      pre_read_t read;
      read.addr = m_axi_araddr;
      read.len = m_axi_arlen;
      read.beat = 0;
      read.issued = cycle;
      pre_ar_open[m_axi_arid].push_back(read);
      if (int'(m_axi_arid) == PreVictim && pre_in_save(m_axi_araddr, m_axi_arlen)) begin
        pre_restore_reads++;
      end
    end
  end
end

// COUNTS
function automatic int unsigned pre_count(const ref pre_event_t events[$], input int ctx,
                                          input longint unsigned after);
  int unsigned count;
  count = 0;
  foreach (events[i]) begin
    if ((ctx < 0 || int'(events[i].ctx) == ctx) && events[i].cycle >= after) count++;
  end
  return count;
endfunction

function automatic int unsigned pre_raster_preempts(input int ctx);
  int unsigned count;
  count = 0;
  foreach (pre_preempts[i]) begin
    if (int'(pre_preempts[i].ctx) == ctx && pre_preempts[i].state == SLOT_RASTER) count++;
  end
  return count;
endfunction

// Whether a slot holds a job of the context now.
function automatic bit pre_holds_slot(input int unsigned ctx);
  for (int s = 0; s < NumSlots; s++) begin
    if (pre_state_q[s] != SLOT_FREE && int'(pre_job_q[s].pass.ctx) == ctx) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic pre_summary(input string what);
  note($sformatf("%s: %0d victim drops, %0d victim RASTER preemptions, %0d waiting victim tiles taken back, %0d saves, %0d restores, %0d restore reads, %0d preempt pulses in all",
                 what, pre_count(pre_drops, PreVictim, 0), pre_raster_preempts(PreVictim),
                 pre_takebacks, pre_saves, pre_restores, pre_restore_reads, pre_preempts.size()));
endtask

// Checks that hold in every preemption test.
task automatic pre_common_checks();
  check(pre_order_errors == 0,
        $sformatf("%0d restore reads were issued before every write response of the save had returned",
                  pre_order_errors));
  check(pre_double_saves == 0,
        $sformatf("%0d saves started while the victim held a saved tile", pre_double_saves));
  check(pre_grant_errors == 0,
        $sformatf("%0d victim grants went to another tile before a dropped or saved one",
                  pre_grant_errors));
  check(pre_protect_errors == 0,
        $sformatf("%0d protected tiles were preempted before rasterizing a block", pre_protect_errors));
  check(pre_owed.size() == 0, $sformatf("%0d dropped or saved victim tiles never granted again",
                                        pre_owed.size()));
  check(pre_early_restores == 0, $sformatf("%0d restores granted without a save", pre_early_restores));
  check(pre_saves == pre_restores,
        $sformatf("%0d saves and %0d restores by the end of the victim's passes", pre_saves,
                  pre_restores));
  check(pre_count(pre_drops, PrePriority, 0) == 0 && pre_raster_preempts(PrePriority) == 0,
        "a tile of the priority context was dropped or preempted");
  check(pre_save_writes.size() == 0 || pre_raster_preempts(PreVictim) != 0,
        "save writes without a RASTER preemption");
  foreach (pre_save_writes[i]) begin
    if (pre_save_writes[i].answered == 0) begin
      fail($sformatf("save write at %08h has no response at the end", pre_save_writes[i].addr));
      break;
    end
  end
endtask

// Stops of victim tiles after their PRIM_END against the rule of Preemption
task automatic pre_late_note();
  note($sformatf("stops after PRIM_END: %0d allowed, %0d with a next tile or a tile owed, %0d stoppable tiles left running; %0d preemptions beside a tile whose next tile waited",
                 pre_rule_stops, pre_wrong_stops, pre_missed_stops, pre_next_chances));
endtask

task automatic pre_late_checks();
  check(pre_wrong_stops == 0,
        $sformatf("%0d victim tiles were stopped after their PRIM_END with a next tile or a tile of their context owed",
                  pre_wrong_stops));
  check(pre_missed_stops == 0,
        $sformatf("%0d victim tiles after their PRIM_END, with no next tile and no tile owed, were not stopped for the priority tile sent to their slot",
                  pre_missed_stops));
endtask

// BUILD
// A context's scene at the heap offset, with a ring of 2^ring_log2 entries.
task automatic pre_build(input int unsigned c, input chr_scene_pkg::scene_pass_t passes[$],
                         input int unsigned ring_log2, ref chr_ref_pkg::image_t image,
                         ref chr_ref_pkg::image_t expected, output reg_ctx_t built);
  built.scene = chr_scene_pkg::scene_new(region(c) + RenderHeapOffset, ring_log2);
  foreach (passes[p]) built.scene.passes.push_back(passes[p]);
  built.ring = chr_scene_pkg::build_scene(image, built.scene, c);
  foreach (image[addr]) if (!expected.exists(addr)) expected[addr] = image[addr];
endtask

// Copies ring entry 0 to the next count - 1 entries, so that every doorbell repeats the pass.
function automatic void pre_repeat_ring(ref chr_ref_pkg::image_t image,
                                        input chr_ref_pkg::ref_ctx_t ring,
                                        input int unsigned count);
  for (int unsigned entry = 1; entry < count; entry++) begin
    for (int unsigned offset = 0; offset < 64; offset++) begin
      image[ring.ring_base + addr_t'(64 * entry + offset)] = image[ring.ring_base + addr_t'(offset)];
    end
  end
endfunction

// A result of one pass repeated count times over the same targets.
function automatic chr_ref_pkg::ref_result_t pre_repeat_result(input chr_ref_pkg::ref_result_t one,
                                                               input int unsigned count);
  chr_ref_pkg::ref_result_t result;
  result = one;
  result.tile_count = one.tile_count * count;
  result.quad_count_min = one.quad_count_min * count;
  result.quad_count_max = one.quad_count_max * count;
  result.quad_count_no_hiz = one.quad_count_no_hiz * count;
  result.texel_count_min = one.texel_count_min * count;
  result.texel_count_max = one.texel_count_max * count;
  result.texel_count_no_hiz = one.texel_count_no_hiz * count;
  return result;
endfunction

// Square cells of size pixels over the pass, inset by a quarter pixel so that each
// triangle's bounding box stays inside one 8x8 block when the cells are 8 pixels. Each
// triangle can be followed by back-facing copies, which a state with CULL BACK removes.
function automatic void pre_cells(inout chr_scene_pkg::scene_pass_t pass, input int size,
                                  input int unsigned z, input int unsigned state,
                                  input int unsigned backs = 0);
  /* verilator no_inline_task */
  for (int y = 0; y + size <= int'(pass.height); y += size) begin
    for (int x = 0; x + size <= int'(pass.width); x += size) begin
      int x0;
      int y0;
      int x1;
      int y1;
      x0 = 256 * x + 64;
      y0 = 256 * y + 64;
      x1 = 256 * (x + size) - 64;
      y1 = 256 * (y + size) - 64;
      chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x0, y0, x1, y0, x1, y1, z, state));
      for (int unsigned copy = 0; copy < backs; copy++) begin
        chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x0, y0, x1, y1, x1, y0, z, state));
      end
      chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x0, y0, x1, y1, x0, y1, z, state));
      for (int unsigned copy = 0; copy < backs; copy++) begin
        chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x0, y0, x0, y1, x1, y1, z, state));
      end
    end
  end
endfunction

// A 128x64 victim of three layers of squares (8, 4 and 8 pixels), the middle one blended
function automatic chr_scene_pkg::scene_pass_t pre_layered_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(128, 64);
  pass.seed = seed;
  pass.clear_depth = 24'h80_0000;
  state = chr_scene_pkg::state_depth(32'h0, CMP_LESS, 1'b1);
  state.shader.program_id = ProgBary;
  state.shader.constant = 32'hFF00_0000;
  pass.states.push_back(state);
  pass.states.push_back(chr_scene_pkg::state_additive(AddOne));
  pre_cells(pass, 8, 24'h60_0000, 0);
  pre_cells(pass, 4, 24'h50_0000, 1);
  pre_cells(pass, 8, 24'h40_0000, 0);
  return pass;
endfunction

// Whether setup culls the triangle under its state (Setup and culling).
function automatic bit pre_culled(input chr_scene_pkg::scene_pass_t pass,
                                  input chr_scene_pkg::scene_tri_t prim);
  longint area;
  bit front;
  rstate_t state;
  state = pass.states[prim.state];
  area = longint'(prim.v[1].x - prim.v[0].x) * longint'(prim.v[2].y - prim.v[0].y) -
         longint'(prim.v[2].x - prim.v[0].x) * longint'(prim.v[1].y - prim.v[0].y);
  front = state.front_ccw ? area < 0 : area > 0;
  return area == 0 || state.cull == CULL_ALL || (state.cull == CULL_BACK && !front) ||
         (state.cull == CULL_FRONT && front);
endfunction

// Blocks of 8x8 pixels that the triangles' bounding boxes meet, per tile they are binned to,
// inside the render area, for the triangles that setup does not cull. This is the B of the
// bound on a victim's pass time.
function automatic longint unsigned pre_blocks(input chr_scene_pkg::scene_pass_t pass);
  /* verilator no_inline_task */
  longint unsigned blocks;
  int tiles_x;
  int tiles_y;
  blocks = 0;
  tiles_x = (int'(pass.width) + 31) / 32;
  tiles_y = (int'(pass.height) + 31) / 32;
  foreach (pass.tris[i]) begin
    int min_x;
    int max_x;
    int min_y;
    int max_y;
    if (pre_culled(pass, pass.tris[i])) continue;
    min_x = pass.tris[i].v[0].x >>> 8;
    max_x = min_x;
    min_y = pass.tris[i].v[0].y >>> 8;
    max_y = min_y;
    for (int v = 1; v < 3; v++) begin
      if ((pass.tris[i].v[v].x >>> 8) < min_x) min_x = pass.tris[i].v[v].x >>> 8;
      if ((pass.tris[i].v[v].x >>> 8) > max_x) max_x = pass.tris[i].v[v].x >>> 8;
      if ((pass.tris[i].v[v].y >>> 8) < min_y) min_y = pass.tris[i].v[v].y >>> 8;
      if ((pass.tris[i].v[v].y >>> 8) > max_y) max_y = pass.tris[i].v[v].y >>> 8;
    end
    if (min_x < 0) min_x = 0;
    if (min_y < 0) min_y = 0;
    if (max_x > int'(pass.width) - 1) max_x = int'(pass.width) - 1;
    if (max_y > int'(pass.height) - 1) max_y = int'(pass.height) - 1;
    if (min_x > max_x || min_y > max_y) continue;
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        int x0;
        int x1;
        int y0;
        int y1;
        x0 = (min_x > 32 * tx) ? min_x : 32 * tx;
        x1 = (max_x < 32 * tx + 31) ? max_x : 32 * tx + 31;
        y0 = (min_y > 32 * ty) ? min_y : 32 * ty;
        y1 = (max_y < 32 * ty + 31) ? max_y : 32 * ty + 31;
        if (x0 > x1 || y0 > y1) continue;
        blocks += longint'(x1 / 8 - x0 / 8 + 1) * longint'(y1 / 8 - y0 / 8 + 1);
      end
    end
  end
  return blocks;
endfunction

// A small pass of the priority context: one tile or two, a few random triangles.
function automatic chr_scene_pkg::scene_pass_t pre_priority_pass(input int unsigned seed,
                                                                 input int unsigned tiles,
                                                                 input bit textures);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 12;
  options.states = 3;
  options.use_textures = textures;
  options.max_size = 20;
  return chr_scene_pkg::random_pass(seed, 32 * tiles, 32, options);
endfunction

// TARGETS AND IMAGES
// The save area stands as a target of the victim, so that its write bursts pass the burst
// check. It holds no expected byte.
function automatic render_target_t pre_save_target(input int unsigned ctx, input addr_t save_base);
  render_target_t target;
  target.ctx = ctx;
  target.index = 99;
  target.color_base = save_base;
  target.color_pitch = SaveAreaBytes / 32;
  target.depth_base = save_base;
  target.width = 0;
  target.height = 0;
  target.tiles_x = 0;
  target.tiles_y = 1;
  return target;
endfunction

// Memory against the model, byte for byte. Every write burst must lie in a target of its own
// context, or for the victim in its save area.
task automatic pre_compare(const ref chr_ref_pkg::image_t expected, input render_target_t targets[$],
                           input string what);
  render_target_t allowed[$];
  int unsigned mismatches;
  int unsigned outside;
  render_compare_bytes(expected, targets, what, mismatches, outside);
  if (mismatches != 0) fail($sformatf("%s: %0d bytes differ from the model", what, mismatches));
  allowed = targets;
  allowed.push_back(pre_save_target(PreVictim, pre_save_base));
  render_check_bursts(allowed, what, "its targets and save area", 1'b1);
endtask

// REGISTERS
// The victim gets a save area, the priority context CTRL.PRIORITY and a full time bucket.
task automatic pre_program(input chr_ref_pkg::ref_ctx_t victim, input chr_ref_pkg::ref_ctx_t prio,
                           input bit victim_doorbell);
  render_write_list('{ctx_reg(PreVictim, SAVE_BASE), ctx_reg(PreVictim, SAVE_SIZE),
                      ctx_reg(PrePriority, PRIO_BURST)},
                    '{region(PreVictim) + SaveOffset, PreSaveSize, 32'hFFFF});
  reg_program(PrePriority, prio, 32'h3, 1'b0);
  reg_program(PreVictim, victim, 32'h1, victim_doorbell);
endtask

// Waits for the victim's RING_TAIL to reach its head.
task automatic pre_victim_done(input chr_ref_pkg::ref_ctx_t victim, output bit done);
  logic [31:0] tail;
  read_reg(ctx_reg(PreVictim, RING_TAIL), tail);
  done = tail[15:0] == 16'(victim.ring_head);
endtask

// Waits until a victim slot enters RASTER after the call, at most timeout clocks, and with
// single set no longer than the victim's one pass.
task automatic pre_wait_victim_raster(input longint unsigned timeout, input bit single);
  longint unsigned start;
  int unsigned scanned;
  bit entered;
  start = cycle;
  scanned = 0;
  entered = 1'b0;
  forever begin
    // Only the entries added since the last clock are looked at
    while (!entered && scanned < pre_rasters.size()) begin
      entered = int'(pre_rasters[scanned].ctx) == PreVictim && pre_rasters[scanned].cycle >= start;
      scanned++;
    end
    if (entered || cycle - start >= timeout || (single && irq[PreVictim])) break;
    @(posedge clk);
  end
endtask

// Rings priority pass number bell, counted from 1, and returns the clock at which the
// doorbell write was answered.
task automatic pre_ring_priority(input int unsigned bell, input int unsigned entries,
                                 output longint unsigned answered, output bit ok);
  int index;
  bell_ring(PrePriority, bell % entries, index);
  ok = index >= 0;
  answered = ok ? bell_waits[index].answered : cycle;
endtask

// The same, and returns the preemption latency of the doorbell in measured, then waits for
// the pass to end.
task automatic pre_priority_latency(input int unsigned bell, input int unsigned entries,
                                    output longint unsigned latency, output bit measured,
                                    output bit ok);
  int index;
  longint unsigned finish;
  measured = 1'b0;
  latency = 0;
  bell_ring(PrePriority, bell % entries, index);
  ok = index >= 0;
  if (!ok) return;
  bell_latency(index, 100_000, latency, measured);
  if (!measured) begin
    fail($sformatf("doorbell %0d: no quad of the priority context offered in 100000 clocks", bell));
    ok = 1'b0;
    return;
  end
  pass_done_wait(PrePriority, bell, 200_000, finish, ok);
endtask

// The same without the latency
task automatic pre_priority_pass_run(input int unsigned bell, input int unsigned entries,
                                     input longint unsigned timeout, output longint unsigned answered,
                                     output bit ok);
  longint unsigned finish;
  pre_ring_priority(bell, entries, answered, ok);
  if (ok) pass_done_wait(PrePriority, bell, timeout, finish, ok);
endtask

// SET-UP AND END
typedef struct {
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t            victim;
  reg_ctx_t            prio;
  render_target_t      targets[$];
} pre_setup_t;

// Both scenes built and modelled without preemption, with their targets.
task automatic pre_scenes(inout pre_setup_t setup,
                          input chr_scene_pkg::scene_pass_t victim_passes[$],
                          input int unsigned victim_log2,
                          input chr_scene_pkg::scene_pass_t priority_passes[$],
                          input int unsigned priority_log2);
  pre_build(PreVictim, victim_passes, victim_log2, setup.image, setup.expected, setup.victim);
  pre_build(PrePriority, priority_passes, priority_log2, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  setup.prio.result = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);
endtask

// Loads memory, starts the monitor and programs both contexts. The load turns the texel
// monitor on, and texel_check clear turns it off again before the first register write.
task automatic pre_start(const ref pre_setup_t setup, input bit victim_doorbell,
                         input bit texel_check, input addr_t load_first = '0,
                         input addr_t load_last = '0);
  reg_load(setup.image, '{setup.victim, setup.prio}, '{PreVictim, PrePriority});
  if (!texel_check) render_texel_check = 1'b0;
  pre_watch_start(region(PreVictim) + SaveOffset, load_first, load_last);
  pre_program(setup.victim.ring, setup.prio.ring, victim_doorbell);
endtask

// Waits for the victim's ring to end, then stops the monitor.
task automatic pre_victim_end(input int unsigned head, input longint unsigned timeout);
  longint unsigned start;
  bit done;
  start = cycle;
  wait_ring_tail(PreVictim, head, timeout, done);
  note($sformatf("the victim's ring ended %0d clocks after the last doorbell's wait, in clock %0d of the test",
                 cycle - start, cycle - test_start_cycle));
  wait_cycles(200);
  pre_watch = 1'b0;
endtask

// Both contexts and memory against the model, the victim with its pass-done interrupt.
task automatic pre_check_both(const ref pre_setup_t setup);
  chr_ref_pkg::ref_result_t victim_result;
  pre_common_checks();
  victim_result = setup.victim.result;
  victim_result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, victim_result, 1'b0);
  reg_check_context(PrePriority, setup.prio.ring, setup.prio.result);
  reg_texel_report();
  pre_compare(setup.expected, setup.targets, test_name);
endtask

// STOPS AROUND PRIM_END
// Counted from the scheduler's ports: stops of a victim tile in RASTER before and after its
// PRIM_END has left tile fetch, and discarding stores of the victim.
int unsigned pre_early_stops;
int unsigned pre_late_stops;
int unsigned pre_discards;
logic [NumSlots-1:0] pre_end_sent;  // the slot's PRIM_END has left tile fetch

always @(posedge clk) begin
  if (!rst_n) begin
    pre_early_stops = 0;
    pre_late_stops = 0;
    pre_discards = 0;
    pre_end_sent = '0;
  end else if (pre_watch) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (u_dut.u_ctx_sched.slot_state_o[slot] != SLOT_RASTER) pre_end_sent[slot] = 1'b0;
    end
    if (u_dut.u_ctx_sched.preempt_valid_o &&
        u_dut.u_ctx_sched.slot_state_o[u_dut.u_ctx_sched.preempt_slot_o] == SLOT_RASTER &&
        u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.preempt_slot_o].pass.ctx == PreVictim) begin
      if (pre_end_sent[u_dut.u_ctx_sched.preempt_slot_o]) pre_late_stops++;
      else pre_early_stops++;
    end
    if (u_dut.u_ctx_sched.store_valid_o && u_dut.u_ctx_sched.store_ready_i &&
        u_dut.u_ctx_sched.store_discard_o &&
        u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.store_o].pass.ctx == PreVictim) begin
      pre_discards++;
    end
    if (u_dut.u_ctx_sched.fetch_done_i) pre_end_sent[u_dut.u_ctx_sched.fetch_done_slot_i] = 1'b1;
  end
end

// TESTS
// Four random victim passes over one 128x64 target, the later three loading it, and 18
// priority passes of one or two tiles rung at random points of the victim's tiles, with random
// memory and shader timing. The victim is sized to outlast the 18 doorbells by a short margin.
task automatic preempt_random(output bit passed);
  pre_setup_t setup;
  int unsigned bells;
  int unsigned on_victim;

  set_budget(2_500_000);
  pre_random_start(setup, 4, 200);
  pre_random_bells(setup, bells, on_victim);
  check(on_victim >= 16, $sformatf("only %0d doorbells found the victim holding a slot", on_victim));
  check(pre_count(pre_drops, PreVictim, 0) >= 1, "no victim tile was dropped in PREPARE");
  check(pre_saves >= 3, $sformatf("only %0d RASTER preemptions ended in a save", pre_saves));
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// A victim that samples a 128x128 RGBA8 texture (64 KiB) at 4 texels per pixel, so that
// nearly every quad misses in a cold cache, preempted while its misses are outstanding at a
// slow memory.
task automatic preempt_tex_miss(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_pass_t priority_passes[$];
  int unsigned with_misses;
  bit ok;

  set_budget(2_000_000);
  pass = miss_texture_pass(test_seed);
  pre_cells(pass, 8, 24'h40_0000, 0);
  pre_cells(pass, 16, 24'h30_0000, 1);
  passes.push_back(pass);
  for (int i = 0; i < 6; i++) priority_passes.push_back(pre_priority_pass(test_seed + 200 + i, 1, 1'b1));
  pre_scenes(setup, passes, 2, priority_passes, 4);

  u_mem.set_latency(200, 400, 20, 200);
  u_shader.set_latency(20, 200);
  pre_start(setup, 1'b1, 1'b1);

  // Each doorbell waits for the victim to have texture requests in flight in RASTER
  for (int k = 1; k <= 6; k++) begin
    longint unsigned answered;
    longint unsigned start;
    start = cycle;
    pre_wait_victim_raster(100_000, 1'b1);
    if (!irq[PreVictim]) wait_cycles(tb_random(50, 600));
    while (pre_tex_open[PreVictim] < 4 && cycle - start < 100_000 && !irq[PreVictim]) begin
      @(posedge clk);
    end
    pre_priority_pass_run(k, 16, 400_000, answered, ok);
    if (!ok) break;
  end
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);

  with_misses = 0;
  foreach (pre_preempts[i]) begin
    if (int'(pre_preempts[i].ctx) == PreVictim && pre_preempts[i].state == SLOT_RASTER &&
        pre_preempts[i].tex_open != 0) begin
      with_misses++;
    end
  end
  pre_summary(test_name);
  note($sformatf("%0d RASTER preemptions of the victim found its texture requests in flight",
                 with_misses));
  check(with_misses >= 1, "no RASTER preemption found the victim's texture requests in flight");
  check(pre_saves >= 1, "no save of the victim");
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// A victim that loads color and depth with 256 to 400 clocks of read latency, and priority
// doorbells rung while its tiles are in PREPARE with load reads in flight. The priority
// context's reads take 30 clocks, so its tile takes the dropped slot while the late beats
// still arrive. The tile buffer offers no load read of a dropped tile after its drop, and a
// read it offered before is accepted within 4 clocks (Memory port), until the tile is granted
// again.
task automatic preempt_drop_prepare(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_pass_t priority_passes[$];
  chr_scene_pkg::scene_pass_t built;
  chr_scene_pkg::random_options_t options;
  addr_t load_first;
  addr_t load_last;
  int unsigned offered_after;
  int unsigned accepted_late;
  int unsigned accepted_in_time;  // offered before the drop, accepted after it
  bit ok;

  set_budget(2_000_000);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 60;
  options.use_depth_programs = 1'b0;
  pass = chr_scene_pkg::random_pass(test_seed, 128, 64, options);
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  passes.push_back(pass);
  for (int i = 0; i < 8; i++) priority_passes.push_back(pre_priority_pass(test_seed + 300 + i, 1, 1'b0));
  pre_scenes(setup, passes, 2, priority_passes, 4);
  built = setup.victim.scene.passes[0];
  load_first = built.color_base;
  load_last = load_first + built.color_pitch * 64 - 1;
  if (built.depth_base < load_first) load_first = built.depth_base;
  if (built.depth_base + 8 * 16384 - 1 > load_last) begin
    load_last = built.depth_base + 8 * 16384 - 1;
  end

  u_mem.set_latency(256, 400, 1, 100);
  u_mem.set_id_latency(PrePriority, 30, 30);
  pre_start(setup, 1'b1, 1'b1, load_first, load_last);

  // A doorbell each time a victim tile has just been granted with both slots taken
  for (int k = 1; k <= 8; k++) begin
    longint unsigned answered;
    longint unsigned start;
    bit both;
    start = cycle;
    both = 1'b0;
    while (!both && cycle - start < 200_000 && !irq[PreVictim]) begin
      @(posedge clk);
      both = pre_count(pre_grants, PreVictim, cycle - 40) != 0;
      for (int s = 0; s < NumSlots; s++) if (pre_state_q[s] == SLOT_FREE) both = 1'b0;
    end
    pre_priority_pass_run(k, 16, 400_000, answered, ok);
    if (!ok) break;
  end
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);

  // Load requests for a dropped tile's target between its drop and its next grant. Only a
  // request already offered in the clock of the drop may still be accepted, within 4 clocks.
  // The drop is the clock before the slot shows FREE.
  offered_after = 0;
  accepted_late = 0;
  accepted_in_time = 0;
  foreach (pre_drops[d]) begin
    longint unsigned drop;
    longint unsigned regrant;
    addr_t color_first;
    addr_t color_last;
    addr_t depth_first;
    int unsigned tx;
    int unsigned ty;
    if (int'(pre_drops[d].ctx) != PreVictim) continue;
    drop = pre_drops[d].cycle - 1;
    regrant = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (pre_grants[g]) begin
      if (pre_grants[g].cycle > drop && int'(pre_grants[g].ctx) == PreVictim &&
          pre_grants[g].index == pre_drops[d].index && pre_grants[g].cycle < regrant) begin
        regrant = pre_grants[g].cycle;
      end
    end
    tx = pre_drops[d].index % 4;
    ty = pre_drops[d].index / 4;
    color_first = built.color_base + built.color_pitch * 32 * ty;
    color_last = color_first + built.color_pitch * 32 - 1;
    depth_first = built.depth_base + 16384 * pre_drops[d].index;
    foreach (pre_load_reqs[i]) begin
      addr_t addr;
      bit after;
      addr = pre_load_reqs[i].addr;
      if (pre_load_reqs[i].accepted <= drop || pre_load_reqs[i].offered >= regrant) continue;
      if (!(pre_touches(addr, pre_load_reqs[i].len, depth_first, depth_first + 16383) ||
            (pre_touches(addr, pre_load_reqs[i].len, color_first, color_last) &&
             (addr - color_first) % built.color_pitch / 128 == tx))) begin
        continue;
      end
      after = pre_load_reqs[i].offered > drop;
      if (after) offered_after++;
      else if (pre_load_reqs[i].accepted > drop + 4) accepted_late++;
      else begin
        accepted_in_time++;
        continue;
      end
      if (offered_after + accepted_late <= 4) begin
        $display("[%0t] %s: load request at %08h for tile %0d offered in clock %0d and accepted in clock %0d, drop in clock %0d, next grant in clock %0d",
                 $time, test_name, addr, pre_drops[d].index, pre_load_reqs[i].offered,
                 pre_load_reqs[i].accepted, drop, regrant);
      end
    end
  end

  pre_summary(test_name);
  note($sformatf("%0d load beats of the victim returned after a drop of its tile; %0d load requests of %0d at the read client were offered before a drop and accepted after it",
                 pre_late_beats, accepted_in_time, pre_load_reqs.size()));
  check(pre_count(pre_drops, PreVictim, 0) >= 2,
        $sformatf("only %0d victim tiles were dropped in PREPARE", pre_count(pre_drops, PreVictim, 0)));
  check(pre_late_beats != 0, "no load beat of the victim returned after a drop");
  check(pre_load_reqs.size() != 0, "no load request of the victim was seen at the tile buffer's read client");
  check(offered_after == 0,
        $sformatf("%0d load requests of dropped tiles first offered after the drop, before their next grant",
                  offered_after));
  check(accepted_late == 0,
        $sformatf("%0d load requests of dropped tiles accepted more than 4 clocks after the drop",
                  accepted_late));
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// Save write responses held by the memory model, 2,500 clocks after their data for odd
// doorbells and until a release 2,000 clocks after the priority pass ends for even ones. Each
// doorbell comes 0 to 300 clocks after a victim tile enters RASTER. Restore reads must wait
// for every response of the save.
task automatic preempt_restore_held(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_pass_t priority_passes[$];
  addr_t save_base;
  int unsigned released_rounds;
  bit ok;

  set_budget(2_500_000);
  pass = pre_layered_pass(test_seed);
  passes.push_back(pass);
  for (int i = 0; i < 8; i++) priority_passes.push_back(pre_priority_pass(test_seed + 400 + i, 1, 1'b0));
  pre_scenes(setup, passes, 2, priority_passes, 4);
  save_base = region(PreVictim) + SaveOffset;

  u_mem.set_latency(20, 300, 20, 300);
  u_shader.set_latency(50, 300);
  u_mem.hold_write_responses(PreVictim, save_base, save_base + PreSaveSize - 1, 2500);
  pre_start(setup, 1'b1, 1'b1);

  // Odd bells hold for a time, even bells until the release
  released_rounds = 0;
  for (int k = 1; k <= 8; k++) begin
    longint unsigned answered;
    if (k % 2 == 0) begin
      u_mem.release_write_responses();
      u_mem.hold_write_responses(PreVictim, save_base, save_base + PreSaveSize - 1, 0);
    end
    pre_wait_victim_raster(100_000, 1'b1);
    if (!irq[PreVictim]) wait_cycles(tb_random(0, 300));
    pre_priority_pass_run(k, 16, 400_000, answered, ok);
    if (!ok) break;
    if (k % 2 == 0) begin
      if (u_mem.held_write_count() != 0) released_rounds++;
      wait_cycles(2000);
      u_mem.release_write_responses();
      u_mem.hold_write_responses(PreVictim, save_base, save_base + PreSaveSize - 1, 2500);
    end
  end
  u_mem.release_write_responses();
  pre_victim_end(setup.victim.ring.ring_head, 1_500_000);

  pre_summary(test_name);
  note($sformatf("%0d save bursts held by the memory, %0d rounds held until release",
                 u_mem.held_writes, released_rounds));
  check(u_mem.held_writes != 0, "no save write was held");
  check(pre_restore_reads != 0, "no restore read was issued");
  check(released_rounds != 0, "no save was held until its release");
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// The victim's pass alone, then beside one-tile priority passes rung every 1,000 clocks. The
// victim must end within its time alone plus C clocks per block of its triangles, and have a
// tile stopped in RASTER before its PRIM_END, saved and restored at least once. Memory and
// shader latencies are 50
// clocks and the priority pass stores no depth, so that it can end within the period.
// Otherwise the priority context keeps a backlog of passes, holds both slots and the victim
// waits for as long as the doorbells go on. A doorbell that would let the ring fill up is
// skipped and counted.
//
// Each victim triangle is followed by back faces that setup culls. They keep tile fetch
// sending a tile for most of its time in RASTER, so that a doorbell finds its PRIM_END still
// unsent and stops it. Without them the large build sent every stream whole before the next
// doorbell and was never stopped. The victim is one tile on the small build and two on the
// large one. On the small build the priority passes hold both slots for most of the run, and
// a second victim tile nearly tripled its length. A single tile on the large build ended
// before the second doorbell and was never stopped.
task automatic preempt_frequent(output bit passed);
  pre_setup_t setup;
  chr_ref_pkg::image_t expected_victim;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::ref_result_t one;
  render_target_t victim_targets[$];
  rstate_t state;
  longint unsigned blocks;
  longint unsigned alone;
  longint unsigned shared;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned bound;
  int unsigned bells;
  int unsigned skipped;
  bit ok;

  pass = chr_scene_pkg::pass_default((NumLanes == 1) ? 32 : 64, 32);
  pass.seed = test_seed;
  state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
  state.shader.program_id = ProgBary;
  state.shader.constant = 32'hFF00_0000;
  state.cull = CULL_BACK;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_additive(AddOne);
  state.cull = CULL_BACK;
  pass.states.push_back(state);
  pre_cells(pass, 8, 24'h40_0000, 0, PreBackFaces);
  pre_cells(pass, 8, 24'h40_0000, 1, PreBackFaces);
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  blocks = pre_blocks(setup.victim.scene.passes[0]);
  passes.delete();
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = test_seed + 1;
  pass.depth_store = 1'b0;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF40_8020));
  pass.states.push_back(chr_scene_pkg::state_additive(AddOne));
  chr_scene_pkg::add_rect(pass, 2, 3, 27, 30, 24'h10_0000, 0);
  chr_scene_pkg::add_rect(pass, 9, 1, 20, 17, 24'h10_0000, 1);
  passes.push_back(pass);
  pre_build(PrePriority, passes, 8, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 256);
  pre_repeat_ring(setup.expected, setup.prio.ring, 256);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  expected_victim = setup.expected;
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, victim_targets);
  setup.targets = victim_targets;
  reg_targets(PrePriority, setup.prio, setup.targets);
  set_budget(400_000);

  // Alone
  models_benchmark_mode(50, 50);
  pre_start(setup, 1'b0, 1'b1);
  start = cycle;
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);
  pass_done_wait(PreVictim, 1, 200_000, finish, ok);
  alone = finish - start;
  render_texel_check = 1'b0;
  reg_check_context(PreVictim, setup.victim.ring, setup.victim.result);
  pre_compare(expected_victim, victim_targets, {test_name, " alone"});

  // Beside the priority context
  hw_reset(tb_random(3, 20));
  pass_done_reset();
  u_mem.clear_log();
  u_shader.clear_stats();
  models_benchmark_mode(50, 50);
  pre_start(setup, 1'b0, 1'b0);
  bound = alone + PreBlockCost * blocks;
  set_budget(cycle - test_start_cycle + bound + 200_000);
  start = cycle;
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);
  bells = 0;
  skipped = 0;
  while (pass_done_count[PreVictim] == 0 && cycle - start < bound + 50_000) begin
    if (cycle >= start + 1000 * (bells + skipped + 1)) begin
      logic [31:0] tail;
      // Software must not let RING_HEAD overtake RING_TAIL
      read_reg(ctx_reg(PrePriority, RING_TAIL), tail);
      if ((bells - tail[15:0]) % 256 < 250) begin
        bells++;
        ring_doorbell(PrePriority, bells % 256);
      end else begin
        skipped++;
      end
    end
    @(posedge clk);
  end
  shared = (pass_done_count[PreVictim] != 0) ? pass_done_cycle[PreVictim] - start : cycle - start;
  if (pass_done_count[PreVictim] != 0) clear_irq(PreVictim, 2'b01);
  wait_ring_tail(PrePriority, bells % 256, 400_000, ok);
  wait_cycles(200);
  pre_watch = 1'b0;

  pre_summary(test_name);
  $display("preempt_frequent: build=%s alone=%0d shared=%0d blocks=%0d bound=%0d bells=%0d skipped=%0d stops before PRIM_END=%0d after=%0d",
           (NumLanes == 1) ? "small" : "large", alone, shared, blocks, bound, bells, skipped,
           pre_early_stops, pre_late_stops);
  check(pass_done_count[PreVictim] != 0, "the victim's pass did not end");
  check(shared <= bound, $sformatf("the victim's pass took %0d clocks beside the priority context, the bound is %0d",
                                   shared, bound));
  check(pre_raster_preempts(PreVictim) <= blocks,
        $sformatf("the victim was preempted in RASTER %0d times, more than its %0d blocks",
                  pre_raster_preempts(PreVictim), blocks));
  check(pre_count(pre_drops, PreVictim, 0) + pre_raster_preempts(PreVictim) + pre_takebacks != 0,
        "the victim was never dropped, taken back or preempted");
  check(pre_raster_preempts(PreVictim) != 0, "no victim tile was stopped in RASTER");
  check(pre_early_stops != 0, "no victim tile was stopped before its PRIM_END had been sent");
  check(pre_saves != 0 && pre_restores != 0,
        $sformatf("%0d saves and %0d restores of the victim, at least one of each expected",
                  pre_saves, pre_restores));
  pre_common_checks();
  reg_check_context(PreVictim, setup.victim.ring, setup.victim.result);
  setup.prio.ring.ring_head = bells % 256;
  setup.prio.result = pre_repeat_result(one, bells);
  setup.prio.result.irq_status = (bells != 0) ? 2'b01 : 2'b00;
  render_check_context(PrePriority, setup.prio.ring, setup.prio.result, 1'b0);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// The upper half of the fill scene, rendered twice, as the victim with a 500-clock shader
// latency, and a one-tile priority pass rung at a random point of a victim tile. The latency
// runs from the answer to the doorbell's register write to the first quad of the priority
// context offered on quad dispatch. Half the scene keeps the victim busy for every doorbell.
task automatic preempt_latency(output bit passed);
  render_setup_t fill;
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::ref_result_t one;
  longint unsigned latencies[$];
  longint unsigned worst;
  real mean;
  int unsigned victim_passes;
  bit ok;
  bit done;

  set_budget(3_000_000);
  victim_passes = 2;
  fill = render_setup_new();
  fill_scene(fill);
  pass = fill.scenes[0].passes[0];
  pass.height = FillSize / 2;
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  pre_repeat_ring(setup.image, setup.victim.ring, victim_passes);
  pre_repeat_ring(setup.expected, setup.victim.ring, victim_passes);
  setup.victim.ring.ring_head = victim_passes;
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 600, 1, 1'b0));
  pre_build(PrePriority, passes, 5, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 32);
  pre_repeat_ring(setup.expected, setup.prio.ring, 32);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(256, 500);
  pre_start(setup, 1'b1, 1'b0);

  for (int k = 1; k <= 18; k++) begin
    longint unsigned latency;
    bit measured;
    pre_victim_done(setup.victim.ring, done);
    if (done) break;
    pre_wait_victim_raster(200_000, 1'b0);
    wait_cycles(tb_random(1, 1500));
    pre_priority_latency(k, 32, latency, measured, ok);
    if (measured) latencies.push_back(latency);
    if (!ok) break;
    setup.prio.ring.ring_head = k % 32;
  end
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 2_000_000);

  latency_stats(latencies, worst, mean);
  pre_summary(test_name);
  $display("preempt_latency: build=%s worst=%0d mean=%0.0f target=%0d doorbells=%0d",
           (NumLanes == 1) ? "small" : "large", worst, mean, PreLatencyTarget, latencies.size());
  check(latencies.size() >= 16, $sformatf("only %0d doorbells measured while the victim rendered",
                                          latencies.size()));
  check(worst <= PreLatencyTarget, $sformatf("worst preemption latency %0d clocks, target %0d",
                                             worst, PreLatencyTarget));
  check(pre_saves != 0, "no RASTER preemption of the victim ended in a save");
  pre_common_checks();
  setup.victim.result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, setup.victim.result, 1'b0);
  setup.prio.result = pre_repeat_result(one, latencies.size());
  reg_check_context(PrePriority, setup.prio.ring, setup.prio.result);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// RESTART
// A random priority pass can lose every quad to its coverage, culling, scissor, stencil and
// depth tests, and a doorbell without a quad measures no latency. The pass therefore ends
// with a triangle under a state that removes nothing.
function automatic chr_scene_pkg::scene_pass_t pre_restart_priority_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = pre_priority_pass(seed, 1, 1'b0);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF40_8020));
  chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(256 * 4, 256 * 4, 256 * 28, 256 * 4,
                                                            256 * 4, 256 * 28, 0,
                                                            pass.states.size() - 1));
  return pass;
endfunction

// The victim has no save area, so its stopped tiles are restarted from their start. Its pass
// covers a tile with many triangles, and each priority doorbell is rung once the rasterizer
// holds a victim tile's PRIM_END. Such a tile is stopped only while it has no next tile and its
// context owes no tile, so a stop of it is required only where a priority tile is sent to its
// slot then. Whether a stop broke the rule is checked by preempt_late_stop.
task automatic preempt_restart(output bit passed);
  render_setup_t fill;
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::ref_result_t one;
  longint unsigned latencies[$];
  longint unsigned worst;
  real mean;
  logic [31:0] values[4];
  logic [11:0] addrs[4];
  int unsigned victim_passes;
  bit ok;
  bit done;

  set_budget(3_000_000);
  victim_passes = 2;
  fill = render_setup_new();
  fill_scene(fill);
  pass = fill.scenes[0].passes[0];
  pass.height = FillSize / 2;
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  pre_repeat_ring(setup.image, setup.victim.ring, victim_passes);
  pre_repeat_ring(setup.expected, setup.victim.ring, victim_passes);
  setup.victim.ring.ring_head = victim_passes;
  passes.delete();
  passes.push_back(pre_restart_priority_pass(test_seed + 700));
  pre_build(PrePriority, passes, 5, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 32);
  pre_repeat_ring(setup.expected, setup.prio.ring, 32);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  check(one.quad_count_min != 0, "the model gives the priority pass no quad to measure");
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(256, 500);
  pre_start(setup, 1'b0, 1'b0);
  write_reg(ctx_reg(PreVictim, SAVE_SIZE), 32'h0);
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);

  for (int k = 1; k <= 12; k++) begin
    longint unsigned latency;
    longint unsigned start;
    bit measured;
    pre_victim_done(setup.victim.ring, done);
    if (done) break;
    start = cycle;
    while ((pre_end_sent & {NumSlots{1'b1}}) == '0 && cycle - start < 200_000 && !irq[PreVictim]) begin
      @(posedge clk);
    end
    if (irq[PreVictim]) break;
    pre_priority_latency(k, 32, latency, measured, ok);
    if (measured) latencies.push_back(latency);
    if (!ok) break;
    setup.prio.ring.ring_head = k % 32;
  end
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 2_000_000);

  latency_stats(latencies, worst, mean);
  pre_summary(test_name);
  note($sformatf("%0d stops after PRIM_END, %0d discarding stores",
                 pre_late_stops, pre_discards));
  pre_late_note();
  $display("preempt_restart: build=%s worst=%0d mean=%0.0f target=%0d doorbells=%0d",
           (NumLanes == 1) ? "small" : "large", worst, mean, PreLatencyTarget, latencies.size());
  check(latencies.size() >= 4, $sformatf("only %0d doorbells measured while the victim rendered",
                                         latencies.size()));
  check(pre_missed_stops == 0,
        $sformatf("%0d victim tiles after their PRIM_END, with no next tile and no tile owed, were not stopped for the priority tile sent to their slot",
                  pre_missed_stops));
  check(pre_discards != 0, "no stopped victim tile was restarted");
  check(pre_double_restarts == 0,
        $sformatf("%0d victim tiles were restarted a second time", pre_double_restarts));
  check(pre_saves == 0 && pre_save_writes.size() == 0, "the victim without a save area saved a tile");
  check(worst <= PreLatencyTarget, $sformatf("worst preemption latency %0d clocks, target %0d",
                                             worst, PreLatencyTarget));
  pre_common_checks();

  // A restarted tile counts its quads and texels again, so the counters are checked against
  // the model's least values and the quads the shader model saw.
  addrs = '{ctx_reg(PreVictim, RING_TAIL), ctx_reg(PreVictim, TILE_COUNT),
            ctx_reg(PreVictim, FAULT_CAUSE), ctx_reg(PreVictim, QUAD_COUNT)};
  foreach (addrs[i]) read_reg(addrs[i], values[i]);
  check(values[0][15:0] == 16'(setup.victim.ring.ring_head),
        $sformatf("victim RING_TAIL %0d, head %0d", values[0][15:0], setup.victim.ring.ring_head));
  check(values[1] == setup.victim.result.tile_count,
        $sformatf("victim TILE_COUNT %0d, the model gives %0d", values[1],
                  setup.victim.result.tile_count));
  check(values[2] == 0, $sformatf("victim FAULT_CAUSE %0d", values[2]));
  check(values[3] >= setup.victim.result.quad_count_min,
        $sformatf("victim QUAD_COUNT %0d, the model gives at least %0d", values[3],
                  setup.victim.result.quad_count_min));
  check(longint'(values[3]) == u_shader.dispatched_ctx[PreVictim],
        $sformatf("victim QUAD_COUNT %0d, %0d quads dispatched", values[3],
                  u_shader.dispatched_ctx[PreVictim]));
  setup.prio.result = pre_repeat_result(one, latencies.size());
  reg_check_context(PrePriority, setup.prio.ring, setup.prio.result);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// Harness check of the held write responses, which needs no preemption: a victim pass whose
// writes are answered 3,000 clocks late, then one whose writes wait for a release. A pass must
// not end before its last write response.
task automatic preempt_hold_check(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t victim;
  reg_ctx_t prio;
  render_target_t targets[$];
  longint unsigned last_store;
  longint unsigned finish;
  longint unsigned released;
  bit ok;

  set_budget(200_000);
  for (int p = 0; p < 2; p++) begin
    passes.push_back(chr_scene_iso_pkg::store_pass(64, 32, test_seed + p));
    passes[p].depth_store = 1'b1;
  end
  pre_build(PreVictim, passes, 2, image, expected, victim);
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 700, 1, 1'b0));
  pre_build(PrePriority, passes, 2, image, expected, prio);
  victim.result = chr_ref_pkg::run_context(expected, victim.ring);
  reg_targets(PreVictim, victim, targets);

  u_mem.set_latency(10, 60, 10, 60);
  u_mem.hold_write_responses(PreVictim, '0, 32'hFFFF_FFFF, 3000);
  reg_load(image, '{victim}, '{PreVictim});
  pre_watch_start(region(PreVictim) + SaveOffset, '0, '0);
  pre_program(victim.ring, prio.ring, 1'b0);

  // Timed hold over the first pass
  ring_doorbell(PreVictim, 1);
  pass_done_wait(PreVictim, 1, 50_000, finish, ok);
  last_store = 0;
  foreach (u_mem.log_q[i]) if (u_mem.log_q[i].write) last_store = u_mem.log_q[i].cycle;
  note($sformatf("pass 0: last write burst in memory clock %0d, pass ended in clock %0d, %0d bursts held",
                 last_store, u_mem.cycle() - (cycle - finish), u_mem.held_writes));
  check(u_mem.held_writes != 0, "no write was held");
  check(ok && u_mem.cycle() - (cycle - finish) >= last_store + 3000,
        "the first pass ended before its held write responses");

  // Hold until released
  u_mem.release_write_responses();
  u_mem.hold_write_responses(PreVictim, '0, 32'hFFFF_FFFF, 0);
  ring_doorbell(PreVictim, 2);
  wait_cycles(8000);
  check(pass_done_count[PreVictim] == 1, "the second pass ended with its write responses held");
  check(u_mem.held_write_count() != 0, "no write response of the second pass was held");
  released = cycle;
  u_mem.release_write_responses();
  pass_done_wait(PreVictim, 2, 50_000, finish, ok);
  check(ok && finish > released, "the second pass did not end after the release");
  pre_watch = 1'b0;

  victim.result.irq_status = 2'b00;
  render_check_context(PreVictim, victim.ring, victim.result, 1'b0);
  reg_texel_report();
  pre_compare(expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_test_names(output string names[$]);
  names = '{
    "preempt_random",
    "preempt_tex_miss",
    "preempt_drop_prepare",
    "preempt_restore_held",
    "preempt_frequent",
    "preempt_latency",
    "preempt_restart",
    "preempt_hold_check"
  };
endtask

task automatic run_preempt_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_random": preempt_random(passed);
    "preempt_tex_miss": preempt_tex_miss(passed);
    "preempt_drop_prepare": preempt_drop_prepare(passed);
    "preempt_restore_held": preempt_restore_held(passed);
    "preempt_frequent": preempt_frequent(passed);
    "preempt_latency": preempt_latency(passed);
    "preempt_restart": preempt_restart(passed);
    "preempt_hold_check": preempt_hold_check(passed);
    default: found = 1'b0;
  endcase
  pre_watch = 1'b0;
  render_texel_check = 1'b0;
  u_mem.release_write_responses();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
