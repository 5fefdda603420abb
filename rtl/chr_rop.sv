// Color blending of one lane into the color plane of the tile buffer.
module chr_rop
  import chr_pkg::*;
  import chr_rop_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // RETIRED QUADS
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  retire_t in_i,

    // COLOR PLANE
    output logic      crd_valid_o,
    output plane_rd_t crd_o,
    input  word_t     crd_data_i,
    output logic      cwr_valid_o,
    output plane_wr_t cwr_o,

    // COMMIT
    output logic  commit_valid_o,
    output slot_t commit_slot_o,

    input format_e [NumSlots-1:0] slot_fmt_i
);

  `include "chr_assert.svh"

  localparam int unsigned KeyBits = $bits(slot_t) + WordAddrWidth;
  localparam int unsigned WriteStage = 10;
  localparam int unsigned MergeStage = WriteStage - 1;
  localparam int unsigned LastStage = WriteStage + 2;  // two stages past the write, for forwarding
  localparam int unsigned BlendWindow = WriteStage - 4;  // a blending word waits for these stages

  typedef logic [KeyBits-1:0] key_t;

  typedef struct packed {
    logic        access;      // reads the plane word and writes it
    logic        blend;       // needs the stored word in stage 3
    logic        last;        // last word of the quad
    slot_t       slot;
    word_addr_t  word;
    format_e     fmt;
    logic [15:0] coverage;    // per sample of the word
    logic [3:0]  write_mask;
  } ctl_t;

  typedef struct packed {
    blend_t                       blend;
    logic                         quad_x_odd;
    logic                         quad_y_odd;
    color_t [SamplesPerQuad-1:0]  color;  // RGBA16F: the word's samples in 7:0
  } source_t;

  // HELPERS
  // These read a few fields of wide arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t key_of(input ctl_t ctl);
    return {ctl.slot, ctl.word};
  endfunction

  // Bits of one 32-bit sample that a unorm access writes
  function automatic logic [31:0] written_field(input format_e fmt, input logic covered,
                                                input logic [3:0] write_mask);
    channel_fmt_t info;
    logic [31:0]  bits;
    bits = '0;
    for (int unsigned channel = 0; channel < 4; channel++) begin
      info = channel_fmt(fmt, channel);
      if (info.present && covered && write_mask[channel]) begin
        bits = bits | (((32'd1 << info.bits) - 32'd1) << info.offset);
      end
    end
    return bits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ADMISSION
  // An RGBA16F quad enters as two words on consecutive clocks, and a blending word waits
  // while an older access to its word is within BlendWindow stages.
  ctl_t                   entry;
  source_t                entry_source;
  logic                   wide;
  logic                   second_q;
  logic                   second_d;
  logic [BlendWindow:1]   near_hit;
  logic                   hazard;
  logic                   issue;
  logic [LastStage:1]     valid_q;
  ctl_t [LastStage:1]     ctl_q;

  assign wide = (slot_fmt_i[in_i.slot] == FMT_RGBA16F);

  always_comb begin
    entry.slot = in_i.slot;
    entry.fmt = slot_fmt_i[in_i.slot];
    entry.write_mask = in_i.st.blend.write_mask;
    entry.last = !wide || second_q;
    if (!wide) begin
      entry.coverage = in_i.coverage;
      entry.word = quad_word(in_i.qx, in_i.qy);
    end else begin
      entry.coverage = {8'd0, second_q ? in_i.coverage[15:8] : in_i.coverage[7:0]};
      entry.word = quad_word(in_i.qx, {in_i.qy[2:0], second_q});
    end
    entry.access = !in_i.kill && (entry.coverage != '0) && (entry.write_mask != '0);
    entry.blend = entry.access && in_i.st.blend.enable;
  end

  assign entry_source.blend = in_i.st.blend;
  assign entry_source.quad_x_odd = in_i.qx[0];
  assign entry_source.quad_y_odd = in_i.qy[0];

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_entry_color
    if (sample < SamplesPerWideWord) begin : g_low
      assign entry_source.color[sample] = (wide && second_q) ?
          in_i.color[sample+SamplesPerWideWord] : in_i.color[sample];
    end else begin : g_high
      assign entry_source.color[sample] = in_i.color[sample];
    end
  end

  for (genvar stage = 1; stage <= BlendWindow; stage++) begin : g_near
    assign near_hit[stage] = valid_q[stage] && ctl_q[stage].access &&
        (key_of(ctl_q[stage]) == key_of(entry));
  end

  assign hazard = in_valid_i && entry.blend && (near_hit != '0);
  assign issue = in_valid_i && !hazard;
  assign in_ready_o = !in_valid_i || (!hazard && entry.last);
  assign second_d = (issue && wide) ? !second_q : second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= second_d;
    end
  end

  // PIPELINE
  source_t s1_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_q       <= {ctl_q[LastStage-1:1], entry};
    s1_source_q <= entry_source;
  end

  // STAGE 1: PLANE READ
  assign crd_valid_o = valid_q[1] && ctl_q[1].access;
  assign crd_o.slot  = ctl_q[1].slot;
  assign crd_o.word  = ctl_q[1].word;

  // FORWARDING
  // The plane write leaves in stage 10. A word read in stage 1 misses the writes of the three
  // accesses ahead of it at distances 7 to 9, which stage 3 takes from stages 10 to 12. A
  // word that does not blend may follow closer, and stages 4 to 9 take any newer write of
  // its word from stage 10 before the merge.
  function automatic logic same_word(input logic valid_a, input ctl_t ctl_a, input logic valid_b,
                                     input ctl_t ctl_b);
    return valid_a && valid_b && ctl_a.access && ctl_b.access && (key_of(ctl_a) == key_of(ctl_b));
  endfunction

  logic [2:0]                     read_hit_d;  // stage 2 against stages 9, 10 and 11
  logic [2:0]                     read_hit_q;
  logic [MergeStage:4]            late_hit_d;  // stages 3 to 8 against stage 9
  logic [MergeStage:4]            late_hit_q;
  word_t [LastStage:WriteStage] data_q;

  for (genvar distance = 0; distance < 3; distance++) begin : g_read_hit
    assign read_hit_d[distance] = same_word(valid_q[2], ctl_q[2], valid_q[MergeStage+distance],
                                            ctl_q[MergeStage+distance]);
  end

  for (genvar stage = 4; stage <= MergeStage; stage++) begin : g_late_hit
    assign late_hit_d[stage] = same_word(valid_q[stage-1], ctl_q[stage-1], valid_q[MergeStage],
                                         ctl_q[MergeStage]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_q <= '0;
      late_hit_q <= '0;
    end else begin
      read_hit_q <= read_hit_d;
      late_hit_q <= late_hit_d;
    end
  end

  // STAGE 3: STORED WORD
  word_t stored_word;

  always_comb begin
    if (read_hit_q[0]) begin
      stored_word = data_q[WriteStage];
    end else if (read_hit_q[1]) begin
      stored_word = data_q[WriteStage+1];
    end else if (read_hit_q[2]) begin
      stored_word = data_q[WriteStage+2];
    end else begin
      stored_word = crd_data_i;
    end
  end

  // STAGES 4 TO 9: STORED WORD CARRIED TO THE MERGE
  word_t [MergeStage:4] old_q;
  word_t [MergeStage:4] old;

  always_ff @(posedge clk_i) begin
    old_q[4] <= stored_word;
  end

  for (genvar stage = 4; stage <= MergeStage; stage++) begin : g_old
    assign old[stage] = late_hit_q[stage] ? data_q[WriteStage] : old_q[stage];
    if (stage < MergeStage) begin : g_next
      always_ff @(posedge clk_i) begin
        old_q[stage+1] <= old[stage];
      end
    end
  end

  // ARITHMETIC
  word_t unorm_result;
  word_t wide_result;

  chr_rop_unorm u_unorm (
      .clk_i       (clk_i),
      .fmt_i       (ctl_q[1].fmt),
      .blend_i     (s1_source_q.blend),
      .quad_x_odd_i(s1_source_q.quad_x_odd),
      .quad_y_odd_i(s1_source_q.quad_y_odd),
      .color_i     (s1_source_q.color),
      .dst_i       (stored_word),
      .result_o    (unorm_result)
  );

  chr_rop_fp16 u_fp16 (
      .clk_i   (clk_i),
      .blend_i (s1_source_q.blend),
      .color_i (s1_source_q.color[SamplesPerWideWord-1:0]),
      .dst_i   (stored_word),
      .result_o(wide_result)
  );

  // STAGE 8: WRITTEN BITS
  // Uncovered samples, masked channels and channels that the format lacks keep their bits.
  // The unorm result is ready a clock ahead of the FP16 one and waits here.
  word_t written;
  word_t s9_written_q;
  word_t s9_unorm_q;

  always_comb begin
    written = '0;
    if (ctl_q[8].fmt == FMT_RGBA16F) begin
      for (int unsigned sample = 0; sample < SamplesPerWideWord; sample++) begin
        for (int unsigned channel = 0; channel < 4; channel++) begin
          if (ctl_q[8].coverage[sample] && ctl_q[8].write_mask[channel]) begin
            written[64*sample+16*channel+:16] = '1;
          end
        end
      end
    end else begin
      for (int unsigned f = 0; f < 7; f++) begin
        if (ctl_q[8].fmt == format_e'(f)) begin
          for (int unsigned sample = 0; sample < SamplesPerQuad; sample++) begin
            written[32*sample+:32] = written_field(format_e'(f), ctl_q[8].coverage[sample],
                                                   ctl_q[8].write_mask);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s9_written_q <= written;
    s9_unorm_q   <= unorm_result;
  end

  // STAGE 9: MERGE
  word_t merged;

  assign merged = (s9_written_q & ((ctl_q[MergeStage].fmt == FMT_RGBA16F) ? wide_result :
                                   s9_unorm_q)) | (~s9_written_q & old[MergeStage]);

  always_ff @(posedge clk_i) begin
    data_q[WriteStage] <= merged;
    for (int unsigned stage = WriteStage + 1; stage <= LastStage; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  // STAGE 10: PLANE WRITE AND COMMIT
  assign cwr_valid_o = valid_q[WriteStage] && ctl_q[WriteStage].access;
  assign cwr_o.slot = ctl_q[WriteStage].slot;
  assign cwr_o.word = ctl_q[WriteStage].word;
  assign cwr_o.data = data_q[WriteStage];

  assign commit_valid_o = valid_q[WriteStage] && ctl_q[WriteStage].last;
  assign commit_slot_o = ctl_q[WriteStage].slot;

  // ASSERTIONS
  `CHR_ASSERT(in_payload_stable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CHR_ASSERT(second_word_follows, second_q |-> in_valid_i)
  `CHR_ASSERT(target_format, crd_valid_o |-> format_is_target(slot_fmt_i[crd_o.slot]))
  `CHR_ASSERT(write_needs_access, cwr_valid_o |-> ctl_q[WriteStage].access)
  `CHR_ASSERT(blend_sees_every_write, (late_hit_q != '0) |-> !(|(late_hit_q & {
              ctl_q[9].blend, ctl_q[8].blend, ctl_q[7].blend, ctl_q[6].blend, ctl_q[5].blend,
              ctl_q[4].blend})))
  `CHR_ASSERT(plane_data_known,
              valid_q[3] && ctl_q[3].access && (read_hit_q == '0) |-> !$isunknown(crd_data_i))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_COVER(blend_wait, in_valid_i && hazard)
  `CHR_COVER(wide_second_wait, in_valid_i && second_q && hazard)
  `CHR_COVER(forward_into_read, valid_q[3] && read_hit_q[0])
  `CHR_COVER(forward_nine_ahead, valid_q[3] && (read_hit_q == 3'b100))
  `CHR_COVER(forward_into_merge, valid_q[MergeStage] && late_hit_q[MergeStage])

endmodule
