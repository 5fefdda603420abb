-- Per-pixel ordering protocol of chr_order, chr_zs and chr_hiz. Rule "clock" is one clock.
--
-- Covered: one lane, two quad positions in one HiZ block, both tile slots, three scoreboard
-- entries, allocation in submission order with the early/late decision in the allocation
-- stage, the per-(slot, position) lists, the early depth access before dispatch, shader
-- return in any order, retirement at the list head, the late access at retirement, one plane
-- read and one plane write per clock shared by the early and late stages (late first),
-- read-modify-write with PlaneRdLatency and forwarding, the pending-late count, the
-- uncommitted-retirement count, slot idle, and the HiZ pending raise and lower counts.
--
-- Streams: a free tile of two quads on slot 0 (any position, kind and depth 1 or 2) followed
-- by a one-quad tile on slot 1, and three fixed review streams that reuse slot 0 as a third
-- tile. Timing is free: raster gaps, return order, the late stage's stalls and chr_rop's
-- commits are chosen every clock.
--
-- Left out by the cut-down: free streams of three or more quads (make model-deep checks three
-- at one depth), stencil (it shares the depth word and its access pattern), color values
-- (chr_rop is an in-order queue with any commit delay), one sample per quad instead of 16,
-- HiZ culling and its bounds, context halt and kill, QUAD_QUOTA, dispatch back-pressure, the
-- second lane of the large build, quads with Z_WRITE 0 and a retirement stage that waits while
-- a head is ready. Depth is 0 to 3 with clear value 3, and the functions are LESS and ALWAYS.

const
  NumEntries : 3;
  NumTiles : 3;
  MaxQuads : 4;  -- per tile
  FreeQuads : 2;  -- in the free tile
  MaxDepth : 3;
  ClearDepth : 3;
  PlaneRdLatency : 2;
  FifoDepth : 2;
  RopDepth : 2;
  RunFree : true;  -- include the free stream
  FreeZMin : 1;  -- depths of the free stream
  FreeZMax : 2;

  -- 0 is the specified protocol. Others seed a known fault for the mutant runs.
  Mutant : 0;
  MutIdleNoCommit : 1;  -- slot idle ignores uncommitted retirements
  MutFreeReleases : 2;  -- pending-late count released when the entry is freed
  MutNoForward : 3;  -- no forwarding from writes in the pipeline
  MutNoListBypass : 4;  -- append and retire of one list in a clock lose the new quad
  MutEarlyFirst : 5;  -- early traffic ahead of retirement traffic at the read port
  MutDoneOnWrite : 6;  -- late_done only for a late quad that writes

type
  tag_t : 0..NumEntries-1;
  ptr_t : 0..NumEntries;  -- NumEntries is the null pointer
  slot_t : 0..1;
  pos_t : 0..1;
  depth_t : 0..MaxDepth;
  seq_t : 0..MaxQuads;
  count_t : 0..MaxQuads;
  tile_t : 0..NumTiles;

  kind_t : enum {
    K_LESS,     -- LESS, writes depth
    K_ALWAYS,   -- ALWAYS, writes depth
    K_DROP,     -- DISCARDS state, the shader discards the sample
    K_KEEP,     -- DISCARDS state, the shader keeps the sample
    K_SHADER    -- WRITES_DEPTH, LESS, the shader returns z
  };

  scenario_t : enum {FREE, LAST_LATE, DISCARD_THEN_EARLY, FULL_SCOREBOARD};
  phase_t : enum {P_EARLY, P_SHADING, P_DONE};
  slot_state_t : enum {S_FREE, S_RASTER, S_DRAIN};

  quad_t : record
    slot : slot_t;
    pos : pos_t;
    seq : seq_t;  -- submission index at its (slot, position)
    z : depth_t;
    kind : kind_t;
    before : depth_t;  -- in-order depth ahead of this quad
    hiz_held : boolean;  -- counted at raster, not yet released
  end;

  entry_t : record
    valid : boolean;
    q : quad_t;
    late : boolean;
    phase : phase_t;
    next : ptr_t;
  end;

  zop_t : record
    valid : boolean;
    tag : tag_t;  -- early stage only
    q : quad_t;
    late : boolean;
    data : depth_t;  -- read data, kept current by forwarding
  end;

  retired_t : record
    q : quad_t;
    late : boolean;
  end;

var
  scenario : scenario_t;

  -- RASTER AND SLOTS
  tile : tile_t;
  tiles_done : tile_t;
  rastering : boolean;
  ending : boolean;
  qn : count_t;
  qreg_valid : boolean;
  qreg : quad_t;
  next_valid : boolean;
  next_pos : pos_t;
  next_z : depth_t;
  next_kind : kind_t;
  slot_state : array [slot_t] of slot_state_t;
  shadow : array [slot_t] of array [pos_t] of depth_t;
  submitted : array [slot_t] of array [pos_t] of seq_t;
  retired : array [slot_t] of array [pos_t] of seq_t;

  -- CHR_ORDER
  entries : array [tag_t] of entry_t;
  head : array [slot_t] of array [pos_t] of ptr_t;
  tail : array [slot_t] of array [pos_t] of ptr_t;
  pend_late : array [slot_t] of array [pos_t] of count_t;
  uncommitted : array [slot_t] of count_t;

  -- CHR_HIZ
  hiz_raise : array [slot_t] of count_t;
  hiz_lower : array [slot_t] of count_t;

  -- CHR_ZS
  efifo : array [0..FifoDepth-1] of tag_t;
  ecount : 0..FifoDepth;
  epipe : array [1..PlaneRdLatency] of zop_t;
  lfifo : array [0..FifoDepth-1] of retired_t;
  lcount : 0..FifoDepth;
  lpipe : array [1..PlaneRdLatency] of zop_t;

  -- CHR_ROP
  rop : array [0..RopDepth-1] of retired_t;
  rcount : 0..RopDepth;

  -- TILE BUFFER
  plane : array [slot_t] of array [pos_t] of depth_t;

  -- SCENARIO MARKS
  retire_mark : boolean;  -- a late quad of slot 0, position 0 retired last clock
  alloc_after_retire : boolean;  -- and a quad there was allocated this clock
  finished : boolean;

-- QUAD STATE

function is_late_state(k : kind_t) : boolean;
begin
  return k = K_DROP | k = K_KEEP | k = K_SHADER;
end;

function may_raise(k : kind_t) : boolean;
begin
  return k = K_ALWAYS | k = K_SHADER;
end;

-- Every kind writes depth with LESS or ALWAYS.
function may_lower(k : kind_t) : boolean;
begin
  return true;
end;

function z_pass(k : kind_t; z : depth_t; stored : depth_t) : boolean;
begin
  return k = K_ALWAYS | z < stored;
end;

-- In-order result of one quad on the stored depth.
function in_order(k : kind_t; z : depth_t; stored : depth_t) : depth_t;
begin
  if k != K_DROP & z_pass(k, z, stored) then
    return z;
  endif;
  return stored;
end;

-- SCENARIO STREAMS

function scen_len(s : scenario_t; t : tile_t) : count_t;
begin
  if s = LAST_LATE then
    if t = 0 then return 3; endif;
    return 1;
  endif;
  if s = DISCARD_THEN_EARLY then
    if t = 0 then return 3; endif;
    return 1;
  endif;
  if s = FULL_SCOREBOARD then
    if t = 0 then return 4; endif;
    return 1;
  endif;
  if t = 0 then return FreeQuads; endif;
  return 1;
end;

-- The free stream stops after the slot 1 tile, the review cases reuse slot 0.
function num_tiles(s : scenario_t) : tile_t;
begin
  if s = FREE then return 2; endif;
  return NumTiles;
end;

-- Only the first tile of the free stream is chosen quad by quad.
function free_tile() : boolean;
begin
  return scenario = FREE & tile = 0;
end;



function scen_pos(s : scenario_t; t : tile_t; i : count_t) : pos_t;
begin
  if s = LAST_LATE & t = 0 & i = 2 then return 1; endif;
  if s = DISCARD_THEN_EARLY & t = 0 & i = 0 then return 1; endif;
  if s = FULL_SCOREBOARD & t = 0 & i = 2 then return 1; endif;
  return 0;
end;

function scen_z(s : scenario_t; t : tile_t; i : count_t) : depth_t;
begin
  if t != 0 then return 2; endif;
  if s = LAST_LATE then
    if i = 0 then return 2; endif;
    if i = 1 then return 1; endif;
    return 0;
  endif;
  if i = 1 then return 1; endif;
  return 2;
end;

function scen_kind(s : scenario_t; t : tile_t; i : count_t) : kind_t;
begin
  if t != 0 then return K_LESS; endif;
  if s = LAST_LATE then
    if i = 0 then return K_LESS; endif;
    if i = 1 then return K_SHADER; endif;
    return K_KEEP;
  endif;
  if s = DISCARD_THEN_EARLY then
    if i = 0 then return K_LESS; endif;
    if i = 1 then return K_KEEP; endif;
    return K_ALWAYS;
  endif;
  if i = 0 then return K_LESS; endif;
  if i = 1 then return K_SHADER; endif;
  return K_ALWAYS;
end;

-- HELPERS

function slot_idle(s : slot_t) : boolean;
begin
  for t : tag_t do
    if entries[t].valid & entries[t].q.slot = s then return false; endif;
  endfor;
  if Mutant = MutIdleNoCommit then return true; endif;
  return uncommitted[s] = 0;
end;

function slot_writes_pending(s : slot_t) : boolean;
begin
  for i : 1..PlaneRdLatency do
    if epipe[i].valid & epipe[i].q.slot = s then return true; endif;
    if lpipe[i].valid & lpipe[i].q.slot = s then return true; endif;
  endfor;
  for i : 0..FifoDepth-1 do
    if i < ecount then
      if entries[efifo[i]].q.slot = s then return true; endif;
    endif;
    if i < lcount then
      if lfifo[i].q.slot = s then return true; endif;
    endif;
  endfor;
  for i : 0..RopDepth-1 do
    if i < rcount then
      if rop[i].q.slot = s then return true; endif;
    endif;
  endfor;
  return false;
end;

function first_free() : ptr_t;
begin
  for t : tag_t do
    if !entries[t].valid then return t; endif;
  endfor;
  return NumEntries;
end;

function lpipe_count() : 0..PlaneRdLatency;
var n : 0..PlaneRdLatency;
begin
  n := 0;
  for i : 1..PlaneRdLatency do
    if lpipe[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clear_zop(var op : zop_t);
begin
  undefine op;
  op.valid := false;
end;

procedure clear_entry(var e : entry_t);
begin
  undefine e;
  e.valid := false;
end;

-- A write lands in the plane and is forwarded to every read still in the pipelines.
procedure plane_write(s : slot_t; p : pos_t; z : depth_t);
begin
  plane[s][p] := z;
  if Mutant != MutNoForward then
    for i : 1..PlaneRdLatency do
      if epipe[i].valid then
        if !epipe[i].late & epipe[i].q.slot = s & epipe[i].q.pos = p then
          epipe[i].data := z;
        endif;
      endif;
      if lpipe[i].valid then
        if lpipe[i].late & lpipe[i].q.slot = s & lpipe[i].q.pos = p then
          lpipe[i].data := z;
        endif;
      endif;
    endfor;
  endif;
end;

procedure hiz_release(var q : quad_t);
begin
  assert q.hiz_held = (may_raise(q.kind) | may_lower(q.kind)) "HiZ release of a quad twice or uncounted";
  if may_raise(q.kind) then
    assert hiz_raise[q.slot] > 0 "HiZ raise count underflow";
    hiz_raise[q.slot] := hiz_raise[q.slot] - 1;
  endif;
  if may_lower(q.kind) then
    assert hiz_lower[q.slot] > 0 "HiZ lower count underflow";
    hiz_lower[q.slot] := hiz_lower[q.slot] - 1;
  endif;
  q.hiz_held := false;
end;

-- Slot leaves DRAIN. The store reads the planes from here on.
procedure store_slot(s : slot_t);
begin
  assert !slot_writes_pending(s) "slot idle with a plane write pending";
  for p : pos_t do
    assert plane[s][p] = shadow[s][p] "final depth differs from the in-order result";
    assert retired[s][p] = submitted[s][p] "quad not retired at store";
    assert pend_late[s][p] = 0 "pending-late count not zero at slot idle";
    assert head[s][p] = NumEntries & tail[s][p] = NumEntries "list not empty at slot idle";
  endfor;
  assert hiz_raise[s] = 0 & hiz_lower[s] = 0 "HiZ pending count not zero at slot idle";
  slot_state[s] := S_FREE;
  tiles_done := tiles_done + 1;
end;

-- A returned list head retires as soon as the late channel has room, in any order across lists.
function retire_ready() : boolean;
begin
  if lcount = FifoDepth then return false; endif;
  for i : 0..3 do
    if head[i / 2][i % 2] != NumEntries then
      if entries[head[i / 2][i % 2]].phase = P_DONE then return true; endif;
    endif;
  endfor;
  return false;
end;

-- FREE STREAM
-- The next quad of the free tile is chosen as soon as the previous one has left the raster.
-- The first quad takes position 0, because the positions are symmetric.

function free_kind(k : kind_t) : boolean;
begin
  return k = K_LESS | k = K_ALWAYS | k = K_DROP | k = K_SHADER;
end;

function need_pick() : boolean;
begin
  return free_tile() & rastering & !ending & !next_valid & qn < FreeQuads;
end;

ruleset p : pos_t; z : FreeZMin..FreeZMax; k : kind_t do
rule "pick next quad"
  need_pick() & free_kind(k) & (qn > 0 | p = 0)
==>
begin
  next_valid := true;
  next_pos := p;
  next_z := z;
  next_kind := k;
end;
endruleset;

-- ONE CLOCK
-- raster: 1 presents the next quad. ret: tag returned by the shader, NumEntries for none.
-- ret_sel: (slot, position) list whose head retires, 4 for none. late_go: the late stage may
-- take a quad (low models chr_rop back-pressure). commit: chr_rop commits its oldest quad.

ruleset raster : 0..1; ret : ptr_t; ret_sel : 0..4; late_go : boolean; commit : boolean do
rule "clock"
  !need_pick() &
  (raster = 0 |
   raster = 1 & rastering & !ending & qn < scen_len(scenario, tile) &
     (!free_tile() | next_valid)) &
  (ret = NumEntries | entries[ret].valid & entries[ret].phase = P_SHADING) &
  (ret_sel = 4 & !retire_ready() | ret_sel != 4 & head[ret_sel / 2][ret_sel % 2] != NumEntries &
     entries[head[ret_sel / 2][ret_sel % 2]].phase = P_DONE) &
  (!late_go | lcount > 0) &
  (!commit | rcount > 0)
==>
var
  old_phase : array [tag_t] of phase_t;
  old_valid : array [tag_t] of boolean;
  old_plane : array [slot_t] of array [pos_t] of depth_t;
  old_pend : array [slot_t] of array [pos_t] of count_t;
  old_rcount : 0..RopDepth;
  wr_valid : boolean;
  wr_slot : slot_t;
  wr_pos : pos_t;
  wr_z : depth_t;
  op : zop_t;
  nop : zop_t;
  read_busy : boolean;
  late_wrote : boolean;
  early_wants : boolean;
  old_next : array [tag_t] of ptr_t;
  alloc_hit : boolean;
  t : tag_t;
  a : ptr_t;
  h : tag_t;
  s : slot_t;
  p : pos_t;
  k : kind_t;
  z : depth_t;
  late : boolean;
  alloc_s : slot_t;
  alloc_p : pos_t;
begin
  -- START OF CLOCK
  for i : tag_t do
    old_valid[i] := entries[i].valid;
    if entries[i].valid then
      old_phase[i] := entries[i].phase;
      old_next[i] := entries[i].next;
    else
      undefine old_phase[i];
      undefine old_next[i];
    endif;
  endfor;
  old_plane := plane;
  old_pend := pend_late;
  old_rcount := rcount;
  wr_valid := false;
  undefine wr_slot; undefine wr_pos; undefine wr_z;

  -- DRAIN TO STORE
  for i : slot_t do
    if slot_state[i] = S_DRAIN & slot_idle(i) then
      store_slot(i);
    endif;
  endfor;

  -- CHR_ZS EARLY STAGE RESULT
  if epipe[PlaneRdLatency].valid then
    op := epipe[PlaneRdLatency];
    if op.late then
      entries[op.tag].phase := P_SHADING;
    else
      assert op.data = op.q.before "stale read at the early test";
      if z_pass(op.q.kind, op.q.z, op.data) then
        plane_write(op.q.slot, op.q.pos, op.q.z);
        wr_valid := true; wr_slot := op.q.slot; wr_pos := op.q.pos; wr_z := op.q.z;
        entries[op.tag].phase := P_SHADING;
      else
        entries[op.tag].phase := P_DONE;
      endif;
      hiz_release(entries[op.tag].q);
    endif;
  endif;

  -- CHR_ZS LATE STAGE RESULT
  if lpipe[PlaneRdLatency].valid then
    op := lpipe[PlaneRdLatency];
    if op.late then
      late_wrote := false;
      if op.q.kind != K_DROP then
        assert op.data = op.q.before "stale read at the late test";
        if z_pass(op.q.kind, op.q.z, op.data) then
          assert !wr_valid "two plane writes in one clock";
          late_wrote := true;
          plane_write(op.q.slot, op.q.pos, op.q.z);
          wr_valid := true; wr_slot := op.q.slot; wr_pos := op.q.pos; wr_z := op.q.z;
        endif;
      endif;

      -- A late quad that writes nothing still sends late_done, in the clock its write would
      -- have reached the plane. Without it the count would stay up into the slot's next tile.
      if Mutant != MutFreeReleases & (Mutant != MutDoneOnWrite | late_wrote) then
        assert pend_late[op.q.slot][op.q.pos] > 0 "pending-late count underflow";
        pend_late[op.q.slot][op.q.pos] := pend_late[op.q.slot][op.q.pos] - 1;
      endif;
      hiz_release(op.q);
    endif;
    assert rcount < RopDepth "chr_rop overflow";
    rop[rcount].q := op.q;
    rop[rcount].late := op.late;
    rcount := rcount + 1;
  endif;

  -- CHR_ZS PIPELINE ADVANCE
  for i := PlaneRdLatency to 2 by -1 do
    epipe[i] := epipe[i-1];
    lpipe[i] := lpipe[i-1];
  endfor;
  clear_zop(epipe[1]);
  clear_zop(lpipe[1]);

  -- CHR_ZS LATE STAGE ISSUE
  early_wants := false;
  if ecount > 0 then
    early_wants := !entries[efifo[0]].late;
  endif;
  read_busy := Mutant = MutEarlyFirst & early_wants;
  if late_go & lcount > 0 & rcount + lpipe_count() < RopDepth then
    if !(lfifo[0].late & read_busy) then
      nop.valid := true;
      undefine nop.tag;
      nop.q := lfifo[0].q;
      nop.late := lfifo[0].late;
      if nop.late then
        nop.data := old_plane[nop.q.slot][nop.q.pos];
        read_busy := true;
      else
        undefine nop.data;
      endif;
      lpipe[1] := nop;
      for i := 0 to FifoDepth-2 do
        if i + 1 < lcount then lfifo[i] := lfifo[i+1]; else undefine lfifo[i]; endif;
      endfor;
      undefine lfifo[FifoDepth-1];
      lcount := lcount - 1;
    endif;
  endif;

  -- CHR_ZS EARLY STAGE ISSUE
  if ecount > 0 then
    t := efifo[0];
    if !early_wants | !read_busy | Mutant = MutEarlyFirst then
      nop.valid := true;
      nop.tag := t;
      nop.q := entries[t].q;
      nop.late := entries[t].late;
      if nop.late then
        undefine nop.data;
      else
        nop.data := old_plane[nop.q.slot][nop.q.pos];
      endif;
      epipe[1] := nop;
      for i := 0 to FifoDepth-2 do
        if i + 1 < ecount then efifo[i] := efifo[i+1]; else undefine efifo[i]; endif;
      endfor;
      undefine efifo[FifoDepth-1];
      ecount := ecount - 1;
    endif;
  endif;

  -- Reads issued this clock see the plane before this clock's write.
  if wr_valid & Mutant != MutNoForward then
    if epipe[1].valid then
      if !epipe[1].late & epipe[1].q.slot = wr_slot & epipe[1].q.pos = wr_pos then
        epipe[1].data := wr_z;
      endif;
    endif;
    if lpipe[1].valid then
      if lpipe[1].late & lpipe[1].q.slot = wr_slot & lpipe[1].q.pos = wr_pos then
        lpipe[1].data := wr_z;
      endif;
    endif;
  endif;

  -- SHADER RETURN
  if ret != NumEntries then
    if old_valid[ret] then
      if old_phase[ret] = P_SHADING then
        entries[ret].phase := P_DONE;
      endif;
    endif;
  endif;

  -- ALLOCATION
  alloc_hit := false;
  alloc_after_retire := false;
  a := first_free();
  if qreg_valid & a != NumEntries & ecount < FifoDepth then
    s := qreg.slot;
    p := qreg.pos;
    late := is_late_state(qreg.kind) | old_pend[s][p] > 0;
    if late then
      pend_late[s][p] := pend_late[s][p] + 1;
    endif;
    alloc_after_retire := retire_mark & s = 0 & p = 0;
    entries[a].valid := true;
    entries[a].q := qreg;
    entries[a].late := late;
    entries[a].phase := P_EARLY;
    entries[a].next := NumEntries;
    if tail[s][p] = NumEntries then
      head[s][p] := a;
    else
      entries[tail[s][p]].next := a;
    endif;
    tail[s][p] := a;
    efifo[ecount] := a;
    ecount := ecount + 1;
    qreg_valid := false;
    undefine qreg;
    alloc_hit := true;
    alloc_s := s;
    alloc_p := p;
  endif;

  -- RETIREMENT
  retire_mark := false;
  if ret_sel != 4 then
    s := ret_sel / 2;
    p := ret_sel % 2;
    if head[s][p] != NumEntries then
      h := head[s][p];
      if old_valid[h] & lcount < FifoDepth then
        if old_phase[h] = P_DONE then
          assert entries[h].q.seq = retired[s][p] "retirement out of submission order";
          retired[s][p] := retired[s][p] + 1;
          lfifo[lcount].q := entries[h].q;
          lfifo[lcount].late := entries[h].late;
          lcount := lcount + 1;
          uncommitted[s] := uncommitted[s] + 1;
          if entries[h].late & s = 0 & p = 0 then retire_mark := true; endif;
          if Mutant = MutFreeReleases & entries[h].late then
            pend_late[s][p] := pend_late[s][p] - 1;
          endif;

          -- Head and append in one clock: the appended quad becomes the head.
          if old_next[h] != NumEntries then
            head[s][p] := old_next[h];
          elsif alloc_hit & alloc_s = s & alloc_p = p & Mutant != MutNoListBypass then
            head[s][p] := a;
          else
            head[s][p] := NumEntries;
            tail[s][p] := NumEntries;
          endif;
          clear_entry(entries[h]);
        endif;
      endif;
    endif;
  endif;

  -- CHR_ROP COMMIT
  if commit & old_rcount > 0 then
    assert !rop[0].q.hiz_held "quad committed without its HiZ release";
    assert uncommitted[rop[0].q.slot] > 0 "uncommitted count underflow";
    uncommitted[rop[0].q.slot] := uncommitted[rop[0].q.slot] - 1;
    for i := 0 to RopDepth-2 do
      if i + 1 < rcount then rop[i] := rop[i+1]; else undefine rop[i]; endif;
    endfor;
    undefine rop[RopDepth-1];
    rcount := rcount - 1;
  endif;

  -- RASTER
  if !rastering & tile < num_tiles(scenario) then
    s := tile % 2;
    if slot_state[s] = S_FREE then
      slot_state[s] := S_RASTER;
      rastering := true;
      ending := false;
      qn := 0;
      for i : pos_t do
        plane[s][i] := ClearDepth;
        shadow[s][i] := ClearDepth;
        submitted[s][i] := 0;
        retired[s][i] := 0;
      endfor;
    endif;
  endif;

  if rastering & !ending & raster = 1 & !qreg_valid & qn < scen_len(scenario, tile) then
    s := tile % 2;
    if free_tile() then
      p := next_pos;
      k := next_kind;
      z := next_z;
      next_valid := false;
      undefine next_pos; undefine next_z; undefine next_kind;
    else
      p := scen_pos(scenario, tile, qn);
      k := scen_kind(scenario, tile, qn);
      z := scen_z(scenario, tile, qn);
    endif;
    qreg_valid := true;
    qreg.slot := s;
    qreg.pos := p;
    qreg.seq := submitted[s][p];
    qreg.z := z;
    qreg.kind := k;
    qreg.before := shadow[s][p];
    qreg.hiz_held := may_raise(k) | may_lower(k);
    if may_raise(k) then hiz_raise[s] := hiz_raise[s] + 1; endif;
    if may_lower(k) then hiz_lower[s] := hiz_lower[s] + 1; endif;
    shadow[s][p] := in_order(k, z, shadow[s][p]);
    submitted[s][p] := submitted[s][p] + 1;
    qn := qn + 1;
    if qn = scen_len(scenario, tile) then
      ending := true;
    endif;
  endif;
  if rastering & ending & !qreg_valid then
    slot_state[tile % 2] := S_DRAIN;
    rastering := false;
    ending := false;
    undefine qn;
    tile := tile + 1;
  endif;
end;
endruleset;

-- The run ends by toggling a bit, so that the deadlock check does not take the end for a stall.
rule "finished"
  tiles_done = num_tiles(scenario)
==>
begin
  finished := !finished;
end;

-- START STATES

ruleset sc : scenario_t do
startstate "reset"
begin
  scenario := sc;
  tile := 0;
  tiles_done := 0;
  rastering := false;
  ending := false;
  undefine qn;
  qreg_valid := false;
  undefine qreg;
  next_valid := false;
  undefine next_pos; undefine next_z; undefine next_kind;
  for s : slot_t do
    slot_state[s] := S_FREE;
    uncommitted[s] := 0;
    hiz_raise[s] := 0;
    hiz_lower[s] := 0;
    for p : pos_t do
      undefine shadow[s][p];
      undefine submitted[s][p];
      undefine retired[s][p];
      undefine plane[s][p];
      head[s][p] := NumEntries;
      tail[s][p] := NumEntries;
      pend_late[s][p] := 0;
    endfor;
  endfor;
  for t : tag_t do
    clear_entry(entries[t]);
  endfor;
  undefine efifo;
  ecount := 0;
  undefine lfifo;
  lcount := 0;
  for i : 1..PlaneRdLatency do
    clear_zop(epipe[i]);
    clear_zop(lpipe[i]);
  endfor;
  undefine rop;
  rcount := 0;
  retire_mark := false;
  alloc_after_retire := false;
  finished := false;
end;
endruleset;

-- PROPERTIES

assume "free stream selected" RunFree | scenario != FREE;

invariant "slot idle never reported with a plane write pending"
  forall s : slot_t do
    (slot_state[s] = S_DRAIN & slot_idle(s)) -> !slot_writes_pending(s)
  endforall;

invariant "list pointers consistent"
  forall s : slot_t do forall p : pos_t do
    (head[s][p] = NumEntries) = (tail[s][p] = NumEntries)
  endforall endforall;

cover "late write in flight while its slot has no quad left"
  exists s : slot_t do
    slot_state[s] = S_DRAIN & pend_late[s][0] + pend_late[s][1] > 0 &
    forall t : tag_t do !entries[t].valid | entries[t].q.slot != s endforall
  endexists;

cover "quad allocated the clock after a late quad at its position retired" alloc_after_retire;
