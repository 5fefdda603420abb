// Unit test of chr_rop against a blend model written from the interface specification.
module tb_chr_rop;

  import chr_pkg::*;
  import chr_tb_pkg::*;

  localparam int NumFormats = 8;
  localparam int QuadsPerPhase = 400;
  localparam int TimeoutCycles = 200000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int errors = 0;
  int checks = 0;
  rng_t rng;

  always #5 clk_i = !clk_i;

  // DUT
  logic                   in_valid = 1'b0;
  logic                   in_ready;
  retire_t                in_quad;
  logic                   crd_valid;
  plane_rd_t              crd;
  word_t                  crd_data;
  logic                   cwr_valid;
  plane_wr_t              cwr;
  logic                   commit_valid;
  slot_t                  commit_slot;
  format_e [NumSlots-1:0] slot_fmt;

  chr_rop u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (in_quad),
      .crd_valid_o   (crd_valid),
      .crd_o         (crd),
      .crd_data_i    (crd_data),
      .cwr_valid_o   (cwr_valid),
      .cwr_o         (cwr),
      .commit_valid_o(commit_valid),
      .commit_slot_o (commit_slot),
      .slot_fmt_i    (slot_fmt)
  );

  // COLOR PLANE
  // Data of a read leaves two clocks after it, and a read in the clock of a write sees the
  // old word.
  word_t plane[NumSlots][WordsPerLane];
  word_t read_pipe[2];

  always @(posedge clk_i) begin
    if (crd_valid) begin
      read_pipe[0] <= plane[crd.slot][crd.word];
    end else begin
      read_pipe[0] <= 'x;
    end
    read_pipe[1] <= read_pipe[0];
    if (cwr_valid) begin
      plane[cwr.slot][cwr.word] <= cwr.data;
    end
  end

  assign crd_data = read_pipe[1];

  // REFERENCE TABLES
  int dec_table[256];
  int enc_table[4096];
  int dither_matrix[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};

  function automatic int round_half_up(input real value);
    return int'($floor(value + 0.5));
  endfunction

  initial begin
    for (int code = 0; code < 256; code++) begin
      real x;
      real lin;
      x = code / 255.0;
      lin = (x <= 0.04045) ? x / 12.92 : $pow((x + 0.055) / 1.055, 2.4);
      dec_table[code] = round_half_up(4095.0 * lin);
    end
    for (int level = 0; level < 4096; level++) begin
      real y;
      real enc;
      y = level / 4095.0;
      enc = (y <= 0.0031308) ? 12.92 * y : 1.055 * $pow(y, 1.0 / 2.4) - 0.055;
      enc_table[level] = round_half_up(255.0 * enc);
    end
  end

  // FORMAT FIELDS
  // {bits, offset} of each channel, and zero bits for a channel that the format lacks
  function automatic void field_of(input format_e fmt, input int channel, output int bits,
                                   output int offset);
    bits = 8;
    offset = 8 * channel;
    case (fmt)
      FMT_RGB565: begin
        bits = (channel == 3) ? 0 : (channel == 1) ? 6 : 5;
        offset = (channel == 0) ? 11 : (channel == 1) ? 5 : 0;
      end
      FMT_RGBA4: begin
        bits = 4;
        offset = 12 - 4 * channel;
      end
      FMT_RGB10A2: begin
        bits = (channel == 3) ? 2 : 10;
        offset = 10 * channel;
      end
      FMT_R8:  bits = (channel == 0) ? 8 : 0;
      FMT_RG8: bits = (channel < 2) ? 8 : 0;
      default: ;
    endcase
  endfunction

  function automatic int precision_of(input format_e fmt, input int channel);
    if (fmt == FMT_SRGB8_A8) return (channel < 3) ? 12 : 8;
    if (fmt == FMT_RGB10A2) return 10;
    return 8;
  endfunction

  function automatic int widen(input int value, input int from_bits, input int to_bits);
    int result;
    result = 0;
    for (int i = 0; i < to_bits; i++) begin
      result = (result << 1) | ((value >> (from_bits - 1 - (i % from_bits))) & 1);
    end
    return result;
  endfunction

  function automatic int from16(input int code, input int precision);
    return (code * ((1 << precision) - 1) + 32768) >> 16;
  endfunction

  function automatic int scale_div(input longint value, input int precision);
    longint biased;
    biased = value + (64'd1 << (precision - 1));
    return int'((biased + (biased >> precision)) >> precision);
  endfunction

  // UNORM MODEL
  function automatic int unorm_factor(input blend_factor_e code, input int channel,
                                      input int ones, input int s, input int d, input int sa,
                                      input int da, input int k, input int ka);
    case (code)
      BF_ZERO:                     return 0;
      BF_ONE:                      return ones;
      BF_SRC_COLOR:                return s;
      BF_ONE_MINUS_SRC_COLOR:      return ones - s;
      BF_DST_COLOR:                return d;
      BF_ONE_MINUS_DST_COLOR:      return ones - d;
      BF_SRC_ALPHA:                return sa;
      BF_ONE_MINUS_SRC_ALPHA:      return ones - sa;
      BF_DST_ALPHA:                return da;
      BF_ONE_MINUS_DST_ALPHA:      return ones - da;
      BF_CONSTANT_COLOR:           return k;
      BF_ONE_MINUS_CONSTANT_COLOR: return ones - k;
      BF_CONSTANT_ALPHA:           return ka;
      BF_ONE_MINUS_CONSTANT_ALPHA: return ones - ka;
      default: begin
        if (channel == 3) return ones;
        return (sa < ones - da) ? sa : ones - da;
      end
    endcase
  endfunction

  // The stored sample after one blend, for pixel (x, y)
  function automatic logic [31:0] unorm_sample(input format_e fmt, input blend_t blend,
                                               input logic [31:0] stored, input color_t color,
                                               input bit covered, input int x, input int y);
    int stored_value[4];
    int precision[4];
    int bits[4];
    int offset[4];
    int dst[4];
    logic [31:0] result;
    result = stored;
    for (int channel = 0; channel < 4; channel++) begin
      field_of(fmt, channel, bits[channel], offset[channel]);
      precision[channel] = precision_of(fmt, channel);
      stored_value[channel] = (bits[channel] == 0) ? 0 :
          int'((stored >> offset[channel]) & ((32'd1 << bits[channel]) - 1));
      if (bits[channel] == 0) begin
        dst[channel] = (channel == 3) ? (1 << precision[channel]) - 1 : 0;
      end else if (fmt == FMT_SRGB8_A8 && channel < 3) begin
        dst[channel] = dec_table[stored_value[channel]];
      end else begin
        dst[channel] = widen(stored_value[channel], bits[channel], precision[channel]);
      end
    end
    for (int channel = 0; channel < 4; channel++) begin
      int b;
      int ones;
      int s;
      int d;
      int sa;
      int da;
      int k;
      int ka;
      int fs;
      int fd;
      int r;
      int stored_new;
      blend_eq_e equation;
      if (!covered || !blend.write_mask[channel] || bits[channel] == 0) continue;
      b = precision[channel];
      ones = (1 << b) - 1;
      s = from16(int'(color[16*channel+:16]), b);
      d = dst[channel];
      sa = from16(int'(color[63:48]), b);
      da = widen(dst[3], precision[3], b);
      k = widen(int'(blend.constant[8*channel+:8]), 8, b);
      ka = widen(int'(blend.constant[31:24]), 8, b);
      equation = (channel == 3) ? blend.eq_alpha : blend.eq_rgb;
      fs = unorm_factor((channel == 3) ? blend.src_alpha : blend.src_rgb, channel, ones, s, d,
                        sa, da, k, ka);
      fd = unorm_factor((channel == 3) ? blend.dst_alpha : blend.dst_rgb, channel, ones, s, d,
                        sa, da, k, ka);
      if (!blend.enable) begin
        r = s;
      end else begin
        case (equation)
          BEQ_ADD: begin
            r = scale_div(longint'(s) * fs + longint'(d) * fd, b);
            if (r > ones) r = ones;
          end
          BEQ_SUB:     r = scale_div((s * fs > d * fd) ? longint'(s * fs - d * fd) : 0, b);
          BEQ_REV_SUB: r = scale_div((d * fd > s * fs) ? longint'(d * fd - s * fs) : 0, b);
          BEQ_MIN:     r = (s < d) ? s : d;
          default:     r = (s > d) ? s : d;
        endcase
      end
      if (fmt == FMT_SRGB8_A8 && channel < 3) begin
        stored_new = enc_table[r];
      end else if (bits[channel] == b) begin
        stored_new = r;
      end else begin
        int t;
        t = blend.dither ? (2 * dither_matrix[y & 3][x & 3] + 1) << (b - 5) : 1 << (b - 1);
        stored_new = (r * ((1 << bits[channel]) - 1) + t) >> b;
      end
      for (int i = 0; i < bits[channel]; i++) begin
        result[offset[channel]+i] = stored_new[i];
      end
    end
    return result;
  endfunction

  // FP16 MODEL
  function automatic bit half_nan(input logic [15:0] h);
    return h[14:10] == 5'h1F && h[9:0] != 0;
  endfunction

  function automatic bit half_inf(input logic [15:0] h);
    return h[14:10] == 5'h1F && h[9:0] == 0;
  endfunction

  function automatic logic [15:0] half_daz(input logic [15:0] h);
    return (h[14:10] == 0) ? {h[15], 15'd0} : h;
  endfunction

  // Value of a finite operand after denormals are taken as zero
  function automatic real half_value(input logic [15:0] h);
    real magnitude;
    if (h[14:10] == 0) return 0.0;
    magnitude = (1.0 + h[9:0] / 1024.0) * $pow(2.0, int'(h[14:10]) - 15);
    return h[15] ? -magnitude : magnitude;
  endfunction

  // Nearest even FP16 of a non-zero value, with an unbounded exponent, then range limits
  function automatic logic [15:0] half_round(input real value);
    bit sign;
    real magnitude;
    real scaled;
    real fraction;
    int exponent;
    longint significand;
    sign = value < 0.0;
    magnitude = sign ? -value : value;
    exponent = 0;
    while (magnitude >= $pow(2.0, exponent + 1)) exponent++;
    while (magnitude < $pow(2.0, exponent)) exponent--;
    scaled = magnitude * $pow(2.0, 10 - exponent);
    significand = longint'($floor(scaled));
    fraction = scaled - significand;
    if (fraction > 0.5 || (fraction == 0.5 && significand[0])) significand++;
    if (significand == 2048) begin
      significand = 1024;
      exponent++;
    end
    if (exponent >= 16) return {sign, 15'h7C00};
    if (exponent < -14) return {sign, 15'd0};
    return {sign, 5'(exponent + 15), 10'(significand - 1024)};
  endfunction

  function automatic logic [15:0] half_mul(input logic [15:0] a_in, input logic [15:0] b_in);
    logic [15:0] a;
    logic [15:0] b;
    bit sign;
    a = half_daz(a_in);
    b = half_daz(b_in);
    sign = a[15] ^ b[15];
    if (half_nan(a) || half_nan(b)) return 16'h7E00;
    if ((half_inf(a) && b[14:0] == 0) || (half_inf(b) && a[14:0] == 0)) return 16'h7E00;
    if (half_inf(a) || half_inf(b)) return {sign, 15'h7C00};
    if (a[14:0] == 0 || b[14:0] == 0) return {sign, 15'd0};
    return half_round(half_value(a) * half_value(b));
  endfunction

  function automatic logic [15:0] half_add(input logic [15:0] a_in, input logic [15:0] b_in);
    logic [15:0] a;
    logic [15:0] b;
    real sum;
    a = half_daz(a_in);
    b = half_daz(b_in);
    if (half_nan(a) || half_nan(b)) return 16'h7E00;
    if (half_inf(a) && half_inf(b) && a[15] != b[15]) return 16'h7E00;
    if (half_inf(a)) return a;
    if (half_inf(b)) return b;
    if (a[14:0] == 0 && b[14:0] == 0) return {a[15] & b[15], 15'd0};
    sum = half_value(a) + half_value(b);
    if (sum == 0.0) return 16'h0000;
    return half_round(sum);
  endfunction

  function automatic logic [15:0] half_neg(input logic [15:0] h);
    return {~h[15], h[14:0]};
  endfunction

  function automatic logic [15:0] half_pick(input logic [15:0] s_in, input logic [15:0] d_in,
                                            input bit take_max);
    logic [15:0] s;
    logic [15:0] d;
    s = half_daz(s_in);
    d = half_daz(d_in);
    if (half_nan(s) || half_nan(d)) return 16'h7E00;
    if (take_max) return (half_value(d) > half_value(s)) ? d : s;
    return (half_value(d) < half_value(s)) ? d : s;
  endfunction

  function automatic logic [15:0] half_factor(input blend_factor_e code, input int channel,
                                              input logic [63:0] s, input logic [63:0] d,
                                              input logic [31:0] konst);
    logic [15:0] sc;
    logic [15:0] dc;
    logic [15:0] sa;
    logic [15:0] da;
    logic [15:0] k;
    logic [15:0] ka;
    logic [15:0] one;
    one = 16'h3C00;
    sc = half_daz(s[16*channel+:16]);
    dc = half_daz(d[16*channel+:16]);
    sa = half_daz(s[63:48]);
    da = half_daz(d[63:48]);
    k = (konst[8*channel+:8] == 0) ? 16'h0000 : half_round(konst[8*channel+:8] / 255.0);
    ka = (konst[31:24] == 0) ? 16'h0000 : half_round(konst[31:24] / 255.0);
    case (code)
      BF_ZERO:                     return 16'h0000;
      BF_ONE:                      return one;
      BF_SRC_COLOR:                return sc;
      BF_ONE_MINUS_SRC_COLOR:      return half_add(one, half_neg(sc));
      BF_DST_COLOR:                return dc;
      BF_ONE_MINUS_DST_COLOR:      return half_add(one, half_neg(dc));
      BF_SRC_ALPHA:                return sa;
      BF_ONE_MINUS_SRC_ALPHA:      return half_add(one, half_neg(sa));
      BF_DST_ALPHA:                return da;
      BF_ONE_MINUS_DST_ALPHA:      return half_add(one, half_neg(da));
      BF_CONSTANT_COLOR:           return k;
      BF_ONE_MINUS_CONSTANT_COLOR: return half_add(one, half_neg(k));
      BF_CONSTANT_ALPHA:           return ka;
      BF_ONE_MINUS_CONSTANT_ALPHA: return half_add(one, half_neg(ka));
      default: begin
        if (channel == 3) return one;
        return half_pick(sa, half_add(one, half_neg(da)), 1'b0);
      end
    endcase
  endfunction

  function automatic logic [63:0] half_sample(input blend_t blend, input logic [63:0] stored,
                                              input color_t color, input bit covered);
    logic [63:0] result;
    result = stored;
    for (int channel = 0; channel < 4; channel++) begin
      logic [15:0] s;
      logic [15:0] d;
      logic [15:0] ps;
      logic [15:0] pd;
      logic [15:0] r;
      blend_eq_e equation;
      if (!covered || !blend.write_mask[channel]) continue;
      s = color[16*channel+:16];
      d = stored[16*channel+:16];
      equation = (channel == 3) ? blend.eq_alpha : blend.eq_rgb;
      ps = half_mul(s, half_factor((channel == 3) ? blend.src_alpha : blend.src_rgb, channel,
                                   color, stored, blend.constant));
      pd = half_mul(d, half_factor((channel == 3) ? blend.dst_alpha : blend.dst_rgb, channel,
                                   color, stored, blend.constant));
      if (!blend.enable) begin
        r = s;
      end else begin
        case (equation)
          BEQ_ADD:     r = half_add(ps, pd);
          BEQ_SUB:     r = half_add(ps, half_neg(pd));
          BEQ_REV_SUB: r = half_add(pd, half_neg(ps));
          BEQ_MIN:     r = half_pick(s, d, 1'b0);
          default:     r = half_pick(s, d, 1'b1);
        endcase
      end
      result[16*channel+:16] = r;
    end
    return result;
  endfunction

  // EXPECTED WRITES
  typedef struct {
    slot_t      slot;
    word_addr_t word;
    word_t      data;
  } write_t;

  word_t  model[NumSlots][WordsPerLane];
  write_t expected_writes[$];
  slot_t  expected_commits[$];
  int     quads_accepted;
  int     stall_cycles;

  function automatic word_addr_t word_of(input int qx, input int qy);
    return word_addr_t'((qy * QuadsPerSide + qx) / NumLanes);
  endfunction

  // Applies one accepted quad to the model.
  function automatic void model_quad(input retire_t quad, input int tile_x, input int tile_y);
    format_e fmt;
    fmt = slot_fmt[quad.slot];
    expected_commits.push_back(quad.slot);
    if (fmt == FMT_RGBA16F) begin
      for (int w = 0; w < 2; w++) begin
        word_addr_t word;
        word_t      data;
        bit         any;
        word = word_of(quad.qx, 2 * (quad.qy % 8) + w);
        data = model[quad.slot][word];
        any = 0;
        for (int i = 0; i < 8; i++) begin
          bit covered;
          covered = quad.coverage[8*w+i] && !quad.kill;
          any |= covered;
          data[64*i+:64] = half_sample(quad.st.blend, data[64*i+:64], quad.color[8*w+i], covered);
        end
        if (any && quad.st.blend.write_mask != 0) begin
          model[quad.slot][word] = data;
          expected_writes.push_back('{quad.slot, word, data});
        end
      end
    end else begin
      word_addr_t word;
      word_t      data;
      word = word_of(quad.qx, quad.qy);
      data = model[quad.slot][word];
      for (int i = 0; i < 16; i++) begin
        int pixel;
        int x;
        int y;
        pixel = i / 4;
        x = 32 * tile_x + 2 * quad.qx + (pixel % 2);
        y = 32 * tile_y + 2 * quad.qy + (pixel / 2);
        data[32*i+:32] = unorm_sample(fmt, quad.st.blend, data[32*i+:32], quad.color[i],
                                      quad.coverage[i] && !quad.kill, x, y);
      end
      if (!quad.kill && quad.coverage != 0 && quad.st.blend.write_mask != 0) begin
        model[quad.slot][word] = data;
        expected_writes.push_back('{quad.slot, word, data});
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && cwr_valid) begin
      write_t want;
      checks++;
      if (expected_writes.size() == 0) begin
        errors++;
        $error("unexpected write of slot %0d word %0d", cwr.slot, cwr.word);
      end else begin
        want = expected_writes.pop_front();
        if (cwr.slot != want.slot || cwr.word != want.word || cwr.data !== want.data) begin
          errors++;
          if (errors < 10) begin
            $error("write to slot %0d word %0d, expected slot %0d word %0d", cwr.slot, cwr.word,
                   want.slot, want.word);
            for (int i = 0; i < 16; i++) begin
              if (cwr.data[32*i+:32] !== want.data[32*i+:32]) begin
                $display("  bits %0d: seen %h expected %h", 32 * i, cwr.data[32*i+:32],
                         want.data[32*i+:32]);
              end
            end
          end
        end
      end
    end
    if (rst_ni && commit_valid) begin
      checks++;
      if (expected_commits.size() == 0 || expected_commits.pop_front() != commit_slot) begin
        errors++;
        $error("unexpected commit of slot %0d", commit_slot);
      end
    end
  end

  // STIMULUS
  typedef enum int {
    MIX_RANDOM,    // random state, positions and gaps
    MIX_STREAM,    // no blending, one position, no gaps: full rate
    MIX_SPECIAL    // FP16 special values and unorm extremes
  } mix_e;

  function automatic logic [15:0] random_half(input bit special);
    logic [15:0] specials[12] = '{16'h0000, 16'h8000, 16'h3C00, 16'hBC00, 16'h7C00, 16'hFC00,
                                  16'h7E00, 16'h7C01, 16'h0001, 16'h83FF, 16'h7BFF, 16'h0400};
    int pick;
    pick = rng_range(rng, 0, 9);
    if (special && pick < 5) return specials[rng_range(rng, 0, 11)];
    if (pick < 6) return 16'(rng_next(rng));
    // ordinary colors, below 2
    return {1'b0, 5'(rng_range(rng, 5, 15)), 10'(rng_next(rng))};
  endfunction

  function automatic logic [15:0] random_unorm(input bit special);
    int pick;
    pick = rng_range(rng, 0, 9);
    if (special && pick < 4) return (pick < 2) ? 16'h0000 : 16'hFFFF;
    if (pick < 5) return 16'(rng_range(rng, 0, 255) * 257);
    return 16'(rng_next(rng));
  endfunction

  function automatic blend_t random_blend(input mix_e mix);
    blend_t blend;
    blend.enable = (mix != MIX_STREAM) && rng_percent(rng, 80);
    blend.eq_rgb = blend_eq_e'(rng_range(rng, 0, 4));
    blend.eq_alpha = blend_eq_e'(rng_range(rng, 0, 4));
    blend.src_rgb = blend_factor_e'(rng_range(rng, 0, 14));
    blend.dst_rgb = blend_factor_e'(rng_range(rng, 0, 14));
    blend.src_alpha = blend_factor_e'(rng_range(rng, 0, 14));
    blend.dst_alpha = blend_factor_e'(rng_range(rng, 0, 14));
    blend.constant = rng_next(rng);
    blend.write_mask = rng_percent(rng, 60) ? 4'hF : 4'(rng_next(rng));
    blend.dither = rng_percent(rng, 50);
    return blend;
  endfunction

  task automatic run_phase(input format_e fmt0, input format_e fmt1, input mix_e mix);
    int tile_x;
    int tile_y;
    int qy_base;
    int lane;
    slot_fmt[0] = fmt0;
    slot_fmt[1] = fmt1;
    tile_x = rng_range(rng, 0, 40);
    tile_y = rng_range(rng, 0, 40);
    qy_base = rng_range(rng, 0, 15);
    lane = rng_range(rng, 0, NumLanes - 1);
    for (int n = 0; n < QuadsPerPhase; n++) begin
      retire_t quad;
      bit      special;
      int      lane_qx;
      quad = '0;
      special = (mix == MIX_SPECIAL);
      quad.slot = slot_t'(rng_range(rng, 0, NumSlots - 1));
      lane_qx = (mix == MIX_STREAM) ? 0 : rng_range(rng, 0, 2);
      quad.qx = 4'(NumLanes * lane_qx + lane);
      quad.qy = (mix == MIX_STREAM) ? 4'(qy_base) : 4'(qy_base + rng_range(rng, 0, 1));
      quad.kill = (mix == MIX_RANDOM) && rng_percent(rng, 5);
      quad.coverage = (mix == MIX_STREAM || rng_percent(rng, 40)) ? 16'hFFFF :
          16'(rng_next(rng));
      quad.st.blend = random_blend(mix);
      for (int i = 0; i < 16; i++) begin
        for (int channel = 0; channel < 4; channel++) begin
          quad.color[i][16*channel+:16] = (slot_fmt[quad.slot] == FMT_RGBA16F) ?
              random_half(special) : random_unorm(special);
        end
      end
      quad.ctx = ctx_t'(rng_next(rng));
      quad.late = rng_next(rng) % 2;
      // Valid falls only before a gap. In a process that a clock edge has resumed, Verilator
      // 5.052 keeps the first of two nonblocking writes to one variable in that time step, so
      // a fall and a rise in the same clock would leave the quad unsent there.
      if (mix == MIX_RANDOM) begin
        int gap;
        gap = rng_percent(rng, 70) ? 0 : rng_range(rng, 1, 6);
        if (gap != 0) begin
          in_valid <= 1'b0;
          repeat (gap) @(posedge clk_i);
        end
      end
      in_quad <= quad;
      in_valid <= 1'b1;
      @(negedge clk_i);
      while (!in_ready) begin
        stall_cycles++;
        @(negedge clk_i);
      end
      @(posedge clk_i);
      model_quad(quad, tile_x, tile_y);
      quads_accepted++;
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk_i);
    checks++;
    if (expected_writes.size() != 0 || expected_commits.size() != 0) begin
      errors++;
      $error("%0d writes and %0d commits missing", expected_writes.size(),
             expected_commits.size());
      expected_writes.delete();
      expected_commits.delete();
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int word = 0; word < WordsPerLane; word++) begin
        checks++;
        if (plane[slot][word] !== model[slot][word]) begin
          errors++;
          $error("slot %0d word %0d differs at the end of a phase", slot, word);
        end
      end
    end
  endtask

  // Full rate: back-to-back quads at one position without blending never wait, and an
  // RGBA16F quad takes exactly two clocks.
  task automatic run_stream(input format_e fmt);
    int stalls_before;
    int expected_stalls;
    stalls_before = stall_cycles;
    run_phase(fmt, fmt, MIX_STREAM);
    expected_stalls = (fmt == FMT_RGBA16F) ? QuadsPerPhase : 0;
    checks++;
    if (stall_cycles - stalls_before != expected_stalls) begin
      errors++;
      $error("format %0d: %0d stall cycles in a stream of %0d quads, expected %0d", fmt,
             stall_cycles - stalls_before, QuadsPerPhase, expected_stalls);
    end
  endtask

  initial begin
    int unsigned seed;
    seed = run_seed();
    rng = rng_seed(seed, 32'h0B1E);
    $display("tb_chr_rop: seed %0d, %0d lanes", seed, NumLanes);
    slot_fmt = '{default: FMT_RGBA8};
    in_quad = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int word = 0; word < WordsPerLane; word++) begin
        word_t data;
        for (int i = 0; i < WordBits / 32; i++) data[32*i+:32] = rng_next(rng);
        plane[slot][word] = data;
        model[slot][word] = data;
      end
    end
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    for (int f = 0; f < NumFormats; f++) begin
      run_stream(format_e'(f));
    end
    for (int f = 0; f < NumFormats; f++) begin
      run_phase(format_e'(f), format_e'(f), MIX_RANDOM);
      run_phase(format_e'(f), format_e'(f), MIX_SPECIAL);
      run_phase(format_e'(f), format_e'((f + 3) % NumFormats), MIX_RANDOM);
    end

    $display("%0d quads, %0d stall cycles", quads_accepted, stall_cycles);
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk_i);
    $error("timeout");
    $display("%0d passed, %0d failed", checks - errors, errors + 1);
    $finish;
  end

endmodule
