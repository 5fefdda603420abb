// Shader-core model: shades dispatched quads and returns them out of order.
module chr_shader_model
  import chr_pkg::*;
  import chr_tb_pkg::*;
  import chr_shader_pkg::*;
#(
  parameter int unsigned Salt = 32'h5348_4452
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // DISPATCH AND RETURN
  input  logic [NumLanes-1:0]             disp_valid_i,
  output logic [NumLanes-1:0]             disp_ready_o,
  input  shader_quad_t [NumLanes-1:0]     disp_i,
  output logic [NumLanes-1:0]             ret_valid_o,
  input  logic [NumLanes-1:0]             ret_ready_i,
  output shader_ret_t [NumLanes-1:0]      ret_o,

  // TEXTURE
  output logic [NumTexUnits-1:0]          tex_req_valid_o,
  input  tex_ready_t [NumTexUnits-1:0]    tex_req_ready_i,
  output tex_req_t [NumTexUnits-1:0]      tex_req_o,
  input  logic [NumTexUnits-1:0]          tex_rsp_valid_i,
  output logic [NumTexUnits-1:0]          tex_rsp_ready_o,
  input  tex_rsp_t [NumTexUnits-1:0]      tex_rsp_i
);

`include "chr_assert.svh"

  // The model keeps its queues and scoreboards in variables updated in place at the clock
  // edge, and takes whole payloads of which only some fields matter.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NumTags = 1 << TagWidth;

  typedef logic [TexTagWidth-1:0] tex_tag_t;

  typedef struct {
    shader_quad_t    quad;
    longint unsigned dispatched;
    longint unsigned due;
    bit              needs_texels;
    bit              has_texels;
    tex_tag_t        tex_tag;
    texels_t         texel;
    longint unsigned serial;
  } job_t;

  typedef struct {
    int unsigned     lane;
    longint unsigned serial;
  } tex_owner_t;

  typedef struct {
    int unsigned  lane;
    shader_quad_t quad;
    shader_ret_t  result;
    longint unsigned dispatched;
    longint unsigned returned;
  } log_entry_t;

  // CONFIGURATION
  /* verilator lint_off PROCASSINIT */  // defaults set at declaration, changed by test tasks
  int unsigned latency_min = 0;
  int unsigned latency_max = 500;
  int unsigned disp_ready_percent = 80;
  int unsigned ret_gap_percent = 10;
  int unsigned tex_req_gap_percent = 10;
  int unsigned tex_rsp_ready_percent = 80;
  int unsigned max_in_flight = 0;     // quads per lane before ready drops, 0 unlimited
  bit          reorder = 1'b1;        // return any due quad, else the oldest due
  bit          log_enable = 1'b0;
  bit          trace = 1'b0;
  rng_t        rng_q = 64'h5DEE_CE66_D1CE_4E5B ^ {32'h0, Salt};
  /* verilator lint_on PROCASSINIT */

  // STATE
  job_t            jobs [NumLanes][$];
  bit              tag_busy [NumTags];
  tex_req_t        tex_issue_q [NumTexUnits][NumContexts][$];  // waiting to be offered
  tex_owner_t      tex_owner [NumTexUnits][tex_tag_t];
  tex_tag_t        tex_order_q [NumTexUnits][NumContexts][$];  // request order per context
  tex_tag_t        tex_tag_next [NumTexUnits];
  int unsigned     tex_offer_next [NumTexUnits];  // context tried first for the next offer
  bit              ret_busy [NumLanes];
  longint unsigned ret_serial [NumLanes];
  longint unsigned serial_count;
  longint unsigned cycle_q;

  log_entry_t      log_q[$];
  int unsigned     errors;
  longint unsigned dispatched [NumLanes];
  longint unsigned returned [NumLanes];
  longint unsigned dispatched_ctx [NumContexts];
  longint unsigned tex_requests [NumTexUnits];
  longint unsigned tex_responses [NumTexUnits];

  // CONFIGURATION TASKS
  task automatic reseed(input int unsigned seed);
    rng_q = rng_seed(seed, Salt);
  endtask

  task automatic set_latency(input int unsigned low, input int unsigned high);
    latency_min = low;
    latency_max = (high < low) ? low : high;
  endtask

  task automatic set_handshakes(input int unsigned disp_ready, input int unsigned ret_gap,
                                input int unsigned tex_req_gap, input int unsigned tex_rsp_ready);
    disp_ready_percent = disp_ready;
    ret_gap_percent = ret_gap;
    tex_req_gap_percent = tex_req_gap;
    tex_rsp_ready_percent = tex_rsp_ready;
  endtask

  task automatic set_random_mode();
    set_latency(0, 500);
    set_handshakes(80, 10, 10, 80);
    max_in_flight = 0;
    reorder = 1'b1;
  endtask

  // Every quad returns exactly latency clocks after dispatch, or when its texels arrive.
  task automatic set_benchmark_mode(input int unsigned latency);
    set_latency(latency, latency);
    set_handshakes(100, 0, 0, 100);
    max_in_flight = 0;
    reorder = 1'b0;
  endtask

  task automatic clear_stats();
    for (int lane = 0; lane < NumLanes; lane++) begin
      dispatched[lane] = 0;
      returned[lane] = 0;
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) dispatched_ctx[ctx] = 0;
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      tex_requests[unit] = 0;
      tex_responses[unit] = 0;
    end
    log_q.delete();
  endtask

  // STATUS
  function automatic int unsigned in_flight();
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < NumLanes; lane++) count += jobs[lane].size();
    return count;
  endfunction

  function automatic bit idle();
    if (in_flight() != 0) return 1'b0;
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_owner[unit].num() != 0) return 1'b0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (tex_issue_q[unit][ctx].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned total_dispatched();
    longint unsigned count;
    count = 0;
    for (int lane = 0; lane < NumLanes; lane++) count += dispatched[lane];
    return count;
  endfunction

  function automatic longint unsigned total_returned();
    longint unsigned count;
    count = 0;
    for (int lane = 0; lane < NumLanes; lane++) count += returned[lane];
    return count;
  endfunction

  // Callers format the text only once a check has failed, because a $sformatf on every
  // dispatch and texel return costs simulation time. A check's condition is cast to bit, so
  // that an unknown fails it.
  function automatic void fail(input string text);
    errors++;
    $error("%m: %s", text);
  endfunction

  function automatic bit returnable(input int unsigned lane, input int index);
    return jobs[lane][index].due <= cycle_q &&
        (!jobs[lane][index].needs_texels || jobs[lane][index].has_texels);
  endfunction

  // Index of the job to return next on a lane, or -1. The jobs are counted and then walked
  // again to the drawn one, which takes the same draw as a list of candidates without
  // building one every clock.
  function automatic int pick_job(input int unsigned lane);
    int count;
    int chosen;
    count = 0;
    for (int i = 0; i < jobs[lane].size(); i++) begin
      if (returnable(lane, i)) begin
        if (!reorder) return i;
        count++;
      end
    end
    if (count == 0) return -1;
    chosen = int'(rng_range(rng_q, 0, count - 1));
    for (int i = 0; i < jobs[lane].size(); i++) begin
      if (returnable(lane, i)) begin
        if (chosen == 0) return i;
        chosen--;
      end
    end
    return -1;
  endfunction

  function automatic int find_job(input int unsigned lane, input longint unsigned serial);
    for (int i = 0; i < jobs[lane].size(); i++) if (jobs[lane][i].serial == serial) return i;
    return -1;
  endfunction

  // CYCLE COUNT
  always @(posedge clk_i) begin
    cycle_q <= cycle_q + 1;
  end

  // LANES AND TEXTURE PORTS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_ready_o <= '0;
      ret_valid_o <= '0;
      ret_o <= '0;
      tex_req_valid_o <= '0;
      tex_req_o <= '0;
      tex_rsp_ready_o <= '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        jobs[lane].delete();
        ret_busy[lane] = 1'b0;
      end
      for (int tag = 0; tag < NumTags; tag++) tag_busy[tag] = 1'b0;
      for (int unit = 0; unit < NumTexUnits; unit++) begin
        tex_tag_next[unit] = '0;
        tex_offer_next[unit] = 0;
        tex_owner[unit].delete();
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          tex_issue_q[unit][ctx].delete();
          tex_order_q[unit][ctx].delete();
        end
      end
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        int index;

        // Return accepted
        if (ret_valid_o[lane] && ret_ready_i[lane]) begin
          index = find_job(lane, ret_serial[lane]);
          if (index >= 0) begin
            tag_busy[jobs[lane][index].quad.tag] = 1'b0;
            if (log_enable) begin
              log_entry_t entry;
              entry.lane = lane;
              entry.quad = jobs[lane][index].quad;
              entry.result = ret_o[lane];
              entry.dispatched = jobs[lane][index].dispatched;
              entry.returned = cycle_q;
              log_q.push_back(entry);
            end
            jobs[lane].delete(index);
          end
          returned[lane]++;
          ret_busy[lane] = 1'b0;
          ret_valid_o[lane] <= 1'b0;
        end

        // Dispatch accepted
        if (disp_valid_i[lane] && disp_ready_o[lane]) begin
          job_t job;
          shader_quad_t quad;
          quad = disp_i[lane];
          if (tag_busy[quad.tag]) begin
            fail($sformatf("lane %0d: tag %0d dispatched while in flight", lane, quad.tag));
          end
          if (!bit'(quad.coverage != '0)) begin
            fail($sformatf("lane %0d: tag %0d dispatched with no coverage", lane, quad.tag));
          end
          if (!bit'(quad.x[0] == 1'b0 && quad.y[0] == 1'b0)) begin
            fail($sformatf("lane %0d: quad at (%0d, %0d) is not 2x2-aligned", lane, quad.x,
                           quad.y));
          end
          if (!bit'((int'(quad.x) >> 1) % NumLanes == lane)) begin
            fail($sformatf("lane %0d: quad at x %0d belongs to another lane", lane, quad.x));
          end
          tag_busy[quad.tag] = 1'b1;
          job.quad = quad;
          job.dispatched = cycle_q;
          job.due = cycle_q + longint'(rng_range(rng_q, latency_min, latency_max));
          job.needs_texels = uses_texture(quad.program_id);
          job.has_texels = 1'b0;
          job.texel = '0;
          job.serial = serial_count++;
          if (job.needs_texels) begin
            int unsigned unit;
            tex_owner_t owner;
            unit = texture_unit(lane);
            while (tex_owner[unit].exists(tex_tag_next[unit])) tex_tag_next[unit]++;
            job.tex_tag = tex_tag_next[unit];
            tex_tag_next[unit]++;
            owner.lane = lane;
            owner.serial = job.serial;
            tex_owner[unit][job.tex_tag] = owner;
            tex_issue_q[unit][quad.ctx].push_back(texture_request(quad, job.tex_tag));
          end
          jobs[lane].push_back(job);
          dispatched[lane]++;
          dispatched_ctx[quad.ctx]++;
          if (trace) begin
            $display("[%0t] %m lane %0d dispatch tag %0d ctx %0d (%0d, %0d) cov %04h prog %0d",
                     $time, lane, quad.tag, quad.ctx, quad.x, quad.y, quad.coverage,
                     quad.program_id);
          end
        end

        // Offer a return
        if (!ret_busy[lane] && !rng_percent(rng_q, ret_gap_percent)) begin
          index = pick_job(lane);
          if (index >= 0) begin
            ret_busy[lane] = 1'b1;
            ret_serial[lane] = jobs[lane][index].serial;
            ret_valid_o[lane] <= 1'b1;
            ret_o[lane] <= shade(jobs[lane][index].quad, jobs[lane][index].texel);
          end
        end

        disp_ready_o[lane] <= rng_percent(rng_q, disp_ready_percent) &&
            (max_in_flight == 0 || jobs[lane].size() < max_in_flight);
      end

      for (int unit = 0; unit < NumTexUnits; unit++) begin
        bit offer_free;

        // Request accepted
        offer_free = !tex_req_valid_o[unit];
        if (tex_req_valid_o[unit] && tex_req_ready_i[unit][tex_req_o[unit].ctx]) begin
          tex_req_t sent;
          sent = tex_issue_q[unit][tex_req_o[unit].ctx].pop_front();
          tex_order_q[unit][sent.ctx].push_back(sent.tag);
          tex_requests[unit]++;
          tex_req_valid_o[unit] <= 1'b0;
          offer_free = 1'b1;
        end

        // Texels returned
        if (tex_rsp_valid_i[unit] && tex_rsp_ready_o[unit]) begin
          tex_tag_t tag;
          tag = tex_rsp_i[unit].tag;
          tex_responses[unit]++;
          if (!tex_owner[unit].exists(tag)) begin
            fail($sformatf("texture unit %0d: response with unknown tag %0d", unit, tag));
          end else begin
            tex_owner_t owner;
            int index;
            owner = tex_owner[unit][tag];
            index = find_job(owner.lane, owner.serial);
            if (index >= 0) begin
              int unsigned ctx;
              ctx = int'(jobs[owner.lane][index].quad.ctx);
              if (tex_order_q[unit][ctx].size() == 0) begin
                fail($sformatf("texture unit %0d: response tag %0d before its request", unit,
                               tag));
              end else begin
                if (!bit'(tex_order_q[unit][ctx][0] == tag)) begin
                  fail($sformatf("texture unit %0d ctx %0d: response tag %0d, expected %0d", unit,
                                 ctx, tag, tex_order_q[unit][ctx][0]));
                end
                for (int i = 0; i < tex_order_q[unit][ctx].size(); i++) begin
                  if (tex_order_q[unit][ctx][i] == tag) begin
                    tex_order_q[unit][ctx].delete(i);
                    break;
                  end
                end
              end
              jobs[owner.lane][index].texel = tex_rsp_i[unit].texel;
              jobs[owner.lane][index].has_texels = 1'b1;
            end
            tex_owner[unit].delete(tag);
          end
        end

        // Offer the oldest request of a context whose ready is high, taking the contexts in
        // turn. A request whose context is not ready gives way to one that is, and is kept
        // on the port only when no other context can go.
        if (offer_free || !tex_req_ready_i[unit][tex_req_o[unit].ctx]) begin
          int pick;
          pick = -1;
          for (int k = 0; k < NumContexts && pick < 0; k++) begin
            int unsigned ctx;
            ctx = (tex_offer_next[unit] + k) % NumContexts;
            if (tex_issue_q[unit][ctx].size() != 0 && tex_req_ready_i[unit][ctx]) pick = ctx;
          end
          if (pick < 0 && offer_free) begin
            for (int k = 0; k < NumContexts && pick < 0; k++) begin
              int unsigned ctx;
              ctx = (tex_offer_next[unit] + k) % NumContexts;
              if (tex_issue_q[unit][ctx].size() != 0) pick = ctx;
            end
          end
          if (pick >= 0 && !(offer_free && rng_percent(rng_q, tex_req_gap_percent))) begin
            tex_req_valid_o[unit] <= 1'b1;
            tex_req_o[unit] <= tex_issue_q[unit][pick][0];
            tex_offer_next[unit] = (pick + 1) % NumContexts;
          end
        end

        tex_rsp_ready_o[unit] <= rng_percent(rng_q, tex_rsp_ready_percent);
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  // BLOCK PROTOCOL
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_checks
    `CHR_ASSERT(disp_stable, disp_valid_i[lane] && !disp_ready_o[lane] |=>
        disp_valid_i[lane] && $stable(disp_i[lane]))
    `CHR_ASSERT_KNOWN(disp_valid_known, disp_valid_i[lane])
    `CHR_ASSERT_KNOWN(ret_ready_known, ret_ready_i[lane])
    `CHR_ASSERT(disp_payload_known, disp_valid_i[lane] |-> !$isunknown(disp_i[lane]))
  end

  for (genvar unit = 0; unit < NumTexUnits; unit++) begin : gen_unit_checks
    `CHR_ASSERT(tex_rsp_stable, tex_rsp_valid_i[unit] && !tex_rsp_ready_o[unit] |=>
        tex_rsp_valid_i[unit] && $stable(tex_rsp_i[unit]))
    `CHR_ASSERT_KNOWN(tex_rsp_valid_known, tex_rsp_valid_i[unit])
    `CHR_ASSERT_KNOWN(tex_req_ready_known, tex_req_ready_i[unit])
    `CHR_ASSERT(tex_rsp_payload_known, tex_rsp_valid_i[unit] |-> !$isunknown(tex_rsp_i[unit]))
  end

endmodule
