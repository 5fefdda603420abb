package chr_ref_pkg;

  // The model computes in plain integers and reads a few fields of wide records, so width
  // growth and unused bits are expected throughout. Long functions are marked no_inline_task
  // because Verilator would otherwise copy them into every caller.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  import chr_pkg::*;
  import chr_shader_pkg::*;
  import chr_ref_tex_pkg::*;

  typedef logic [7:0] image_t[addr_t];
  typedef logic signed [127:0] wide_t;

  // SAMPLE PATTERN
  localparam int SampleX[4] = '{6, 14, 2, 10};
  localparam int SampleY[4] = '{2, 6, 10, 14};

  localparam int unsigned TileBytesDepth = 16384;

  // CONTEXT INPUT AND RESULTS
  typedef struct {
    addr_t       ring_base;
    int unsigned ring_log2size;
    int unsigned ring_tail;  // first entry to fetch
    int unsigned ring_head;
    int unsigned ctx;
  } ref_ctx_t;

  typedef struct {
    int unsigned     ring_tail;
    logic [1:0]      irq_status;
    int unsigned     tile_count;
    int unsigned     quad_count_min;  // early-state quads all tested early
    int unsigned     quad_count_max;  // early-state quads behind a late quad tested late
    int unsigned     quad_count_no_hiz;  // minimum with HiZ disabled
    longint unsigned texel_count_no_hiz;
    longint unsigned texel_count_min;
    longint unsigned texel_count_max;
    fault_cause_e    fault_cause;
    addr_t           fault_addr;
    int unsigned     passes;
    int unsigned     triangles_drawn;
    int unsigned     triangles_culled;
    longint unsigned samples_covered;
    longint unsigned samples_blended;
    int unsigned     tex_requests;
  } ref_result_t;

  // Decoded texture descriptor.
  typedef struct {
    addr_t       base;
    int          width;
    int          height;
    logic [3:0]  format;
    logic [1:0]  wrap_s;
    logic [1:0]  wrap_t;
    bit          mag_linear;
    bit          min_linear;
    logic [1:0]  mip_mode;
    int          levels;
    int          max_aniso;
    int          min_lod;  // 4.4
    int          max_lod;
  } tex_desc_t;

  // Intermediate values of one texture request, for checks and debug.
  typedef struct {
    longint      s_fixed[4];
    longint      t_fixed[4];
    longint      rx;
    longint      ry;
    int          lambda;
    int          lod;
    int          probes;
    bit          minify;
    int          level0;
    int          level1;
    int          mip_weight;
    bit          linear;
    int          texels;  // TEXEL_COUNT increment
  } tex_trace_t;

  // IMAGE ACCESS
  function automatic logic [7:0] image_byte(const ref image_t image, input addr_t addr);
    return image.exists(addr) ? image[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] image_word(const ref image_t image, input addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = image_byte(image, addr + addr_t'(i));
    return value;
  endfunction

  function automatic void image_write_word(ref image_t image, input addr_t addr,
                                           input logic [31:0] value);
    for (int i = 0; i < 4; i++) image[addr + addr_t'(i)] = value[8*i+:8];
  endfunction

  function automatic void image_read_record(const ref image_t image, input addr_t addr,
                                            output logic [31:0] words[16]);
    for (int i = 0; i < 16; i++) words[i] = image_word(image, addr + addr_t'(4 * i));
  endfunction

  // LOOKUP TABLES
  function automatic longint recip_table(input int index);
    if (index == 0) return (longint'(1) << 24) - 1;
    return (longint'(1) << 34) / longint'(1024 + index);
  endfunction

  // Computed in real arithmetic and refused where the rounding is too close to call.
  function automatic int log_table(input int index);
    /* verilator no_inline_task */
    real value;
    real floor_value;
    value = 256.0 * $ln(1.0 + index / 256.0) / $ln(2.0) + 0.5;
    floor_value = $floor(value);
    if (value - floor_value < 1.0e-9 || value - floor_value > 1.0 - 1.0e-9) begin
      $fatal(1, "log2 table entry %0d is not exactly determined", index);
    end
    return int'(floor_value);
  endfunction

  function automatic int leading_one(input logic [63:0] value);
    for (int position = 63; position >= 0; position--) if (value[position]) return position;
    return -1;
  endfunction

  // recip(v) for v >= 1: 1/v ~ mant * 2^-(exponent+24).
  function automatic void recip(input logic [63:0] value, output longint mant,
                                output int exponent);
    /* verilator no_inline_task */
    int lead;
    logic [63:0] rest;
    logic [21:0] fraction;
    int index;
    longint low_bits;
    longint step;
    lead = leading_one(value);
    if (lead < 0) begin
      mant = 0;
      exponent = 0;
      return;
    end
    rest = value & ~(64'd1 << lead);
    if (lead >= 22) fraction = 22'(rest >> (lead - 22));
    else fraction = 22'(rest << (22 - lead));
    index = int'(fraction[21:12]);
    low_bits = longint'(fraction[11:0]);
    step = recip_table(index) - recip_table(index + 1);
    mant = recip_table(index) - ((step * low_bits) >>> 12);
    exponent = lead;
  endfunction

  // log2(v) for v >= 1, with 8 fraction bits.
  function automatic longint log2_fixed(input logic [63:0] value);
    /* verilator no_inline_task */
    int lead;
    logic [63:0] rest;
    logic [7:0] index;
    lead = leading_one(value);
    if (lead < 0) return 0;
    rest = value & ~(64'd1 << lead);
    if (lead >= 8) index = 8'(rest >> (lead - 8));
    else index = 8'(rest << (8 - lead));
    return 256 * longint'(lead) + longint'(log_table(int'(index)));
  endfunction

  // SATURATION
  function automatic longint saturate(input wide_t value, input int bits);
    wide_t high;
    wide_t low;
    high = (wide_t'(1) <<< (bits - 1)) - 1;
    low = -(wide_t'(1) <<< (bits - 1));
    if (value > high) return longint'(high);
    if (value < low) return longint'(low);
    return longint'(value);
  endfunction

  // PLANES
  typedef struct {
    longint c;
    longint x;
    longint y;
  } ref_plane_t;

  // Vertex offsets and area are in 1/256 pixel, origin_x/origin_y is vertex 0 relative to the
  // tile origin.
  function automatic ref_plane_t plane_setup(input longint a0, input longint a1, input longint a2,
                                             input longint dx1, input longint dy1,
                                             input longint dx2, input longint dy2,
                                             input longint area, input longint origin_x,
                                             input longint origin_y);
    /* verilator no_inline_task */
    ref_plane_t plane;
    longint da1;
    longint da2;
    longint nx;
    longint ny;
    longint mant;
    int exponent;
    wide_t round_term;
    wide_t px;
    wide_t py;
    wide_t pc;
    da1 = a1 - a0;
    da2 = a2 - a0;
    nx = da1 * dy2 - da2 * dy1;
    ny = da2 * dx1 - da1 * dx2;
    recip(64'(area < 0 ? -area : area), mant, exponent);
    round_term = wide_t'(1) <<< (exponent + 3);
    px = (wide_t'(nx) * wide_t'(mant) + round_term) >>> (exponent + 4);
    py = (wide_t'(ny) * wide_t'(mant) + round_term) >>> (exponent + 4);
    if (area < 0) begin
      px = -px;
      py = -py;
    end
    plane.x = saturate(px, 40);
    plane.y = saturate(py, 40);
    pc = (wide_t'(a0) <<< 16) - ((wide_t'(plane.x) * wide_t'(origin_x) +
                                  wide_t'(plane.y) * wide_t'(origin_y)) >>> 4);
    plane.c = saturate(pc, 48);
    return plane;
  endfunction

  function automatic longint plane_eval(input ref_plane_t plane, input longint u, input longint v);
    longint value;
    value = (plane.c + plane.x * u + plane.y * v + (longint'(1) << 15)) >>> 16;
    if (value < 0) return 0;
    if (value > 64'hFF_FFFF) return 64'hFF_FFFF;
    return value;
  endfunction

  // FP32 of iw * 2^(exp_max-150).
  function automatic logic [31:0] iw_to_fp32(input longint iw, input int exp_max);
    /* verilator no_inline_task */
    int lead;
    int biased;
    logic [63:0] aligned;
    if (iw == 0) return 32'h0;
    lead = leading_one(64'(iw));
    biased = lead + exp_max - 23;
    if (biased <= 0) return 32'h0;
    aligned = 64'(iw) << (23 - lead);
    return {1'b0, 8'(biased), aligned[22:0]};
  endfunction

  function automatic bit inv_w_valid(input logic [31:0] value);
    return !value[31] && value[30:23] != 8'h00 && value[30:23] != 8'hFF;
  endfunction

  // STATE DECODE
  function automatic bit state_valid(input logic [31:0] words[16]);
    if (words[5][3:1] > 3'd4 || words[5][6:4] > 3'd4) return 1'b0;
    if (words[5][11:8] == 4'hF || words[5][15:12] == 4'hF || words[5][19:16] == 4'hF ||
        words[5][23:20] == 4'hF) return 1'b0;
    return 1'b1;
  endfunction

  function automatic stencil_face_t face_decode(input logic [31:0] first, input logic [31:0] second);
    /* verilator no_inline_task */
    stencil_face_t face;
    face.func = cmp_func_e'(first[2:0]);
    face.sfail = stencil_op_e'(first[5:3]);
    face.zfail = stencil_op_e'(first[8:6]);
    face.zpass = stencil_op_e'(first[11:9]);
    face.ref_value = first[23:16];
    face.read_mask = second[7:0];
    face.write_mask = second[15:8];
    return face;
  endfunction

  function automatic rstate_t state_decode(input logic [31:0] words[16]);
    /* verilator no_inline_task */
    rstate_t state;
    state.z_test = words[0][0];
    state.z_write = words[0][1];
    state.z_func = cmp_func_e'(words[0][4:2]);
    state.stencil_test = words[0][5];
    state.cull = cull_e'(words[0][7:6]);
    state.front_ccw = words[0][8];
    state.scissor_en = words[0][9];
    state.blend.dither = words[0][10];
    state.front = face_decode(words[1], words[2]);
    state.back = face_decode(words[3], words[4]);
    state.blend.enable = words[5][0];
    state.blend.eq_rgb = blend_eq_e'(words[5][3:1]);
    state.blend.eq_alpha = blend_eq_e'(words[5][6:4]);
    state.blend.src_rgb = blend_factor_e'(words[5][11:8]);
    state.blend.dst_rgb = blend_factor_e'(words[5][15:12]);
    state.blend.src_alpha = blend_factor_e'(words[5][19:16]);
    state.blend.dst_alpha = blend_factor_e'(words[5][23:20]);
    state.blend.write_mask = words[5][27:24];
    state.blend.constant = words[6];
    state.scissor_x0 = words[7][15:0];
    state.scissor_y0 = words[7][31:16];
    state.scissor_x1 = words[8][15:0];
    state.scissor_y1 = words[8][31:16];
    state.shader.program_id = words[9][7:0];
    state.shader.discards = words[9][8];
    state.shader.writes_depth = words[9][9];
    state.shader.early_z_off = words[9][10];
    state.shader.constant = words[10];
    return state;
  endfunction

  // DEPTH AND STENCIL
  function automatic bit compare(input cmp_func_e func, input int unsigned left,
                                 input int unsigned right);
    /* verilator no_inline_task */
    case (func)
      CMP_NEVER: return 1'b0;
      CMP_LESS: return left < right;
      CMP_EQUAL: return left == right;
      CMP_LEQUAL: return left <= right;
      CMP_GREATER: return left > right;
      CMP_NOTEQUAL: return left != right;
      CMP_GEQUAL: return left >= right;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] stencil_apply(input stencil_op_e op, input logic [7:0] old,
                                               input stencil_face_t face);
    /* verilator no_inline_task */
    logic [7:0] value;
    case (op)
      SOP_KEEP: value = old;
      SOP_ZERO: value = 8'h00;
      SOP_REPLACE: value = face.ref_value;
      SOP_INCR: value = (old == 8'hFF) ? old : old + 8'd1;
      SOP_DECR: value = (old == 8'h00) ? old : old - 8'd1;
      SOP_INVERT: value = ~old;
      SOP_INCR_WRAP: value = old + 8'd1;
      default: value = old - 8'd1;
    endcase
    return (old & ~face.write_mask) | (value & face.write_mask);
  endfunction

  // Tests one sample and updates its stored depth and stencil. Returns whether it survives.
  function automatic bit depth_stencil(input zs_state_t zs, input logic [23:0] fragment,
                                       inout logic [31:0] stored);
    /* verilator no_inline_task */
    logic [7:0] stencil;
    logic [23:0] depth;
    stencil = stored[31:24];
    depth = stored[23:0];
    if (zs.stencil_test && !compare(zs.face.func, int'(zs.face.ref_value & zs.face.read_mask),
                                    int'(stencil & zs.face.read_mask))) begin
      stored[31:24] = stencil_apply(zs.face.sfail, stencil, zs.face);
      return 1'b0;
    end
    if (zs.z_test && !compare(zs.z_func, int'(fragment), int'(depth))) begin
      if (zs.stencil_test) stored[31:24] = stencil_apply(zs.face.zfail, stencil, zs.face);
      return 1'b0;
    end
    if (zs.stencil_test) stored[31:24] = stencil_apply(zs.face.zpass, stencil, zs.face);
    if (zs.z_test && zs.z_write) stored[23:0] = fragment;
    return 1'b1;
  endfunction

  // COLOR FORMATS
  typedef logic [63:0] stored_t;  // a sample or pixel in the format's stored bits

  // Bit position and width of a channel in the stored value, width 0 when the format lacks it.
  function automatic void channel_field(input format_e fmt, input int channel,
                                        output int position, output int width);
    /* verilator no_inline_task */
    int positions[4];
    int widths[4];
    case (fmt)
      FMT_RGB565: begin
        positions = '{11, 5, 0, 0};
        widths = '{5, 6, 5, 0};
      end
      FMT_RGBA4: begin
        positions = '{12, 8, 4, 0};
        widths = '{4, 4, 4, 4};
      end
      FMT_RGB10A2: begin
        positions = '{0, 10, 20, 30};
        widths = '{10, 10, 10, 2};
      end
      FMT_R8: begin
        positions = '{0, 0, 0, 0};
        widths = '{8, 0, 0, 0};
      end
      FMT_RG8: begin
        positions = '{0, 8, 0, 0};
        widths = '{8, 8, 0, 0};
      end
      FMT_RGBA16F: begin
        positions = '{0, 16, 32, 48};
        widths = '{16, 16, 16, 16};
      end
      default: begin
        positions = '{0, 8, 16, 24};
        widths = '{8, 8, 8, 8};
      end
    endcase
    position = positions[channel];
    width = widths[channel];
  endfunction

  function automatic int channel_get(input stored_t value, input int position, input int width);
    return int'((value >> position) & ((64'd1 << width) - 1));
  endfunction

  function automatic stored_t channel_put(input stored_t value, input int position,
                                          input int width, input int field);
    stored_t mask;
    mask = ((64'd1 << width) - 1) << position;
    return (value & ~mask) | ((stored_t'(field) << position) & mask);
  endfunction

  function automatic int blend_precision(input format_e fmt, input int channel);
    if (fmt == FMT_RGB10A2) return 10;
    if (fmt == FMT_SRGB8_A8 && channel < 3) return 12;
    return 8;
  endfunction

  function automatic bit is_srgb_channel(input format_e fmt, input int channel);
    return fmt == FMT_SRGB8_A8 && channel < 3;
  endfunction

  function automatic stored_t stored_mask(input format_e fmt);
    int bytes;
    bytes = int'(format_bytes(fmt));
    return (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
  endfunction

  // Repeats the n-bit pattern from the top until m bits are filled.
  function automatic int widen(input int value, input int from_bits, input int to_bits);
    longint filled;
    int bits;
    filled = 0;
    bits = 0;
    while (bits < to_bits) begin
      filled = (filled << from_bits) | longint'(value);
      bits += from_bits;
    end
    return int'(filled >> (bits - to_bits));
  endfunction

  function automatic int unorm16_to(input int value, input int bits);
    return int'((longint'(value) * ((longint'(1) << bits) - 1) + 32768) >> 16);
  endfunction

  localparam int DitherMatrix[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9},
                                        '{15, 7, 13, 5}};

  // A blend result of precision B stored in n bits, with the ordered dither at pixel (x, y).
  function automatic int narrow(input int value, input int from_bits, input int to_bits,
                                input bit dither, input int x, input int y);
    longint round_term;
    if (from_bits == to_bits) return value;
    round_term = longint'(1) << (from_bits - 1);
    if (dither) round_term = longint'(2 * DitherMatrix[y & 3][x & 3] + 1) << (from_bits - 5);
    return int'((longint'(value) * ((longint'(1) << to_bits) - 1) + round_term) >> from_bits);
  endfunction

  // SRGB TABLES
  // Entries are computed from the formulas in real arithmetic at each use, since Verilator
  // allows no package variables in these functions. An entry whose scaled value lies too close
  // to a rounding boundary to be decided in double precision stops the simulation.
  function automatic int round_half_up(input real value, input string what);
    real floor_value;
    floor_value = $floor(value + 0.5);
    if ((value + 0.5) - floor_value < 1.0e-9) $fatal(1, "%s is not exactly determined", what);
    return int'(floor_value);
  endfunction

  function automatic int srgb_dec(input int code);
    /* verilator no_inline_task */
    real x;
    real linear;
    x = real'(code & 255) / 255.0;
    if (x <= 0.04045) linear = x / 12.92;
    else linear = ((x + 0.055) / 1.055) ** 2.4;
    return round_half_up(4095.0 * linear, "DEC entry");
  endfunction

  function automatic int srgb_enc(input int linear);
    /* verilator no_inline_task */
    real y;
    real code;
    y = real'(linear & 4095) / 4095.0;
    if (y <= 0.0031308) code = 12.92 * y;
    else code = 1.055 * (y ** (1.0 / 2.4)) - 0.055;
    return round_half_up(255.0 * code, "ENC entry");
  endfunction

  // FP16
  localparam logic [15:0] Fp16Nan = 16'h7E00;
  localparam logic [15:0] Fp16One = 16'h3C00;

  // An operand with a denormal taken as zero, of value mant * 2^exp (mant 0 for zero).
  typedef struct {
    bit     nan;
    bit     inf;
    bit     sign;
    longint mant;
    int     exp;
  } fp16_value_t;

  function automatic fp16_value_t fp16_unpack(input logic [15:0] bits);
    fp16_value_t value;
    value.sign = bits[15];
    value.nan = bits[14:10] == 5'h1F && bits[9:0] != 0;
    value.inf = bits[14:10] == 5'h1F && bits[9:0] == 0;
    value.mant = 0;
    value.exp = 0;
    if (bits[14:10] != 0 && bits[14:10] != 5'h1F) begin
      value.mant = longint'({1'b1, bits[9:0]});
      value.exp = int'(bits[14:10]) - 25;
    end
    return value;
  endfunction

  function automatic logic [15:0] fp16_flush(input logic [15:0] bits);
    if (bits[14:10] == 0) return {bits[15], 15'h0};
    if (bits[14:10] == 5'h1F && bits[9:0] != 0) return Fp16Nan;
    return bits;
  endfunction

  function automatic int wide_leading_one(input wide_t value);
    for (int position = 126; position >= 0; position--) if (value[position]) return position;
    return -1;
  endfunction

  // The value magnitude * 2^exp (magnitude > 0) rounded to 11 significant bits, ties to even,
  // then limited to the normal range.
  function automatic logic [15:0] fp16_round(input bit sign, input wide_t magnitude,
                                             input int exp);
    /* verilator no_inline_task */
    int lead;
    int shift;
    wide_t kept;
    wide_t rest;
    wide_t half;
    int exponent;
    lead = wide_leading_one(magnitude);
    if (lead > 10) begin
      shift = lead - 10;
      kept = magnitude >> shift;
      rest = magnitude - (kept << shift);
      half = wide_t'(1) << (shift - 1);
      if (rest > half || (rest == half && kept[0])) kept = kept + 1;
      if (kept == 2048) begin
        kept = 1024;
        shift++;
      end
      exp += shift;
    end else begin
      kept = magnitude << (10 - lead);
      exp -= 10 - lead;
    end
    exponent = exp + 10;
    if (exponent >= 16) return {sign, 15'h7C00};
    if (exponent < -14) return {sign, 15'h0000};
    return {sign, 5'(exponent + 15), 10'(kept)};
  endfunction

  function automatic logic [15:0] fp16_mul(input logic [15:0] a_bits, input logic [15:0] b_bits);
    /* verilator no_inline_task */
    fp16_value_t a;
    fp16_value_t b;
    bit sign;
    a = fp16_unpack(a_bits);
    b = fp16_unpack(b_bits);
    sign = a.sign ^ b.sign;
    if (a.nan || b.nan) return Fp16Nan;
    if ((a.inf && !b.inf && b.mant == 0) || (b.inf && !a.inf && a.mant == 0)) return Fp16Nan;
    if (a.inf || b.inf) return {sign, 15'h7C00};
    if (a.mant == 0 || b.mant == 0) return {sign, 15'h0000};
    return fp16_round(sign, wide_t'(a.mant * b.mant), a.exp + b.exp);
  endfunction

  // Exact sum of count FP16 operands divided by 2^scale_log2, rounded once.
  function automatic logic [15:0] fp16_sum(input logic [15:0] terms[4], input int count,
                                           input int scale_log2);
    /* verilator no_inline_task */
    fp16_value_t value[4];
    bit positive_inf;
    bit negative_inf;
    bit all_negative_zero;
    wide_t total;
    for (int i = 0; i < count; i++) begin
      value[i] = fp16_unpack(terms[i]);
      if (value[i].nan) return Fp16Nan;
    end
    positive_inf = 1'b0;
    negative_inf = 1'b0;
    for (int i = 0; i < count; i++) begin
      if (value[i].inf && !value[i].sign) positive_inf = 1'b1;
      if (value[i].inf && value[i].sign) negative_inf = 1'b1;
    end
    if (positive_inf && negative_inf) return Fp16Nan;
    if (positive_inf) return 16'h7C00;
    if (negative_inf) return 16'hFC00;

    // Every normal FP16 value is a whole multiple of 2^-24
    total = 0;
    all_negative_zero = 1'b1;
    for (int i = 0; i < count; i++) begin
      wide_t term;
      term = wide_t'(value[i].mant) <<< (value[i].exp + 24);
      total = value[i].sign ? total - term : total + term;
      if (!(value[i].sign && value[i].mant == 0)) all_negative_zero = 1'b0;
    end
    if (total == 0) return all_negative_zero ? 16'h8000 : 16'h0000;
    if (total < 0) return fp16_round(1'b1, -total, -24 - scale_log2);
    return fp16_round(1'b0, total, -24 - scale_log2);
  endfunction

  function automatic logic [15:0] fp16_add(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] terms[4];
    terms = '{a, b, 16'h0, 16'h0};
    return fp16_sum(terms, 2, 0);
  endfunction

  function automatic logic [15:0] fp16_sub(input logic [15:0] a, input logic [15:0] b);
    return fp16_add(a, {~b[15], b[14:0]});
  endfunction

  function automatic real fp16_real(input logic [15:0] bits);
    fp16_value_t value;
    real magnitude;
    value = fp16_unpack(bits);
    if (value.inf) magnitude = 1.0e30;
    else magnitude = real'(value.mant) * (2.0 ** value.exp);
    return value.sign ? -magnitude : magnitude;
  endfunction

  // MIN and MAX: NaN if either is NaN, the first operand when the two are equal.
  function automatic logic [15:0] fp16_select(input logic [15:0] a, input logic [15:0] b,
                                              input bit take_max);
    logic [15:0] first;
    logic [15:0] second;
    first = fp16_flush(a);
    second = fp16_flush(b);
    if (first == Fp16Nan || second == Fp16Nan) return Fp16Nan;
    if (fp16_real(first) == fp16_real(second)) return first;
    if (take_max) return (fp16_real(first) > fp16_real(second)) ? first : second;
    return (fp16_real(first) < fp16_real(second)) ? first : second;
  endfunction

  // The FP16 value nearest code/255, for the blend constant.
  function automatic logic [15:0] fp16_from_unorm8(input int code);
    wide_t quotient;
    wide_t remainder;
    if (code == 0) return 16'h0000;
    quotient = (wide_t'(code) << 40) / 255;
    remainder = (wide_t'(code) << 40) - quotient * 255;
    return fp16_round(1'b0, (quotient << 1) | wide_t'(remainder != 0), -41);
  endfunction

  // BLENDING
  function automatic longint blend_div(input longint value, input int bits);
    longint rounded;
    rounded = value + (longint'(1) << (bits - 1));
    return (rounded + (rounded >> bits)) >> bits;
  endfunction

  function automatic int div255(input int value);
    return int'(blend_div(longint'(value), 8));
  endfunction

  // Channel values at precision bits: the source converted from unorm16, the destination and
  // constant widened (sRGB destination channels through DEC), a missing channel as 0 or 1.0.
  function automatic int source_at(input color_t src, input int channel, input int bits);
    return unorm16_to(int'(src[16*channel+:16]), bits);
  endfunction

  function automatic int dest_at(input format_e fmt, input stored_t dst, input int channel,
                                 input int bits);
    int position;
    int width;
    channel_field(fmt, channel, position, width);
    if (width == 0) return (channel == 3) ? (1 << bits) - 1 : 0;
    if (is_srgb_channel(fmt, channel)) return srgb_dec(channel_get(dst, position, width));
    return widen(channel_get(dst, position, width), width, bits);
  endfunction

  function automatic int constant_at(input logic [31:0] constant, input int channel,
                                     input int bits);
    return widen(int'(constant[8*channel+:8]), 8, bits);
  endfunction

  function automatic longint blend_factor(input blend_factor_e factor, input format_e fmt,
                                          input int channel, input int bits, input color_t src,
                                          input stored_t dst, input logic [31:0] constant);
    /* verilator no_inline_task */
    longint one;
    longint src_alpha;
    longint dst_alpha;
    one = (longint'(1) << bits) - 1;
    src_alpha = source_at(src, 3, bits);
    dst_alpha = dest_at(fmt, dst, 3, bits);
    case (factor)
      BF_ZERO: return 0;
      BF_ONE: return one;
      BF_SRC_COLOR: return source_at(src, channel, bits);
      BF_ONE_MINUS_SRC_COLOR: return one - source_at(src, channel, bits);
      BF_DST_COLOR: return dest_at(fmt, dst, channel, bits);
      BF_ONE_MINUS_DST_COLOR: return one - dest_at(fmt, dst, channel, bits);
      BF_SRC_ALPHA: return src_alpha;
      BF_ONE_MINUS_SRC_ALPHA: return one - src_alpha;
      BF_DST_ALPHA: return dst_alpha;
      BF_ONE_MINUS_DST_ALPHA: return one - dst_alpha;
      BF_CONSTANT_COLOR: return constant_at(constant, channel, bits);
      BF_ONE_MINUS_CONSTANT_COLOR: return one - constant_at(constant, channel, bits);
      BF_CONSTANT_ALPHA: return constant_at(constant, 3, bits);
      BF_ONE_MINUS_CONSTANT_ALPHA: return one - constant_at(constant, 3, bits);
      BF_SRC_ALPHA_SATURATE: begin
        if (channel == 3) return one;
        return (src_alpha < one - dst_alpha) ? src_alpha : one - dst_alpha;
      end
      default: return 0;
    endcase
  endfunction

  function automatic logic [15:0] blend_factor_fp16(input blend_factor_e factor,
                                                    input int channel, input color_t src,
                                                    input stored_t dst,
                                                    input logic [31:0] constant);
    /* verilator no_inline_task */
    logic [15:0] s;
    logic [15:0] d;
    logic [15:0] k;
    logic [15:0] src_alpha;
    logic [15:0] dst_alpha;
    logic [15:0] constant_alpha;
    s = src[16*channel+:16];
    d = dst[16*channel+:16];
    k = fp16_from_unorm8(int'(constant[8*channel+:8]));
    src_alpha = src[63:48];
    dst_alpha = dst[63:48];
    constant_alpha = fp16_from_unorm8(int'(constant[31:24]));
    case (factor)
      BF_ZERO: return 16'h0000;
      BF_ONE: return Fp16One;
      BF_SRC_COLOR: return s;
      BF_ONE_MINUS_SRC_COLOR: return fp16_sub(Fp16One, s);
      BF_DST_COLOR: return d;
      BF_ONE_MINUS_DST_COLOR: return fp16_sub(Fp16One, d);
      BF_SRC_ALPHA: return src_alpha;
      BF_ONE_MINUS_SRC_ALPHA: return fp16_sub(Fp16One, src_alpha);
      BF_DST_ALPHA: return dst_alpha;
      BF_ONE_MINUS_DST_ALPHA: return fp16_sub(Fp16One, dst_alpha);
      BF_CONSTANT_COLOR: return k;
      BF_ONE_MINUS_CONSTANT_COLOR: return fp16_sub(Fp16One, k);
      BF_CONSTANT_ALPHA: return constant_alpha;
      BF_ONE_MINUS_CONSTANT_ALPHA: return fp16_sub(Fp16One, constant_alpha);
      BF_SRC_ALPHA_SATURATE: begin
        if (channel == 3) return Fp16One;
        return fp16_select(src_alpha, fp16_sub(Fp16One, dst_alpha), 1'b0);
      end
      default: return 16'h0000;
    endcase
  endfunction

  function automatic logic [15:0] blend_channel_fp16(input blend_t state, input int channel,
                                                     input color_t src, input stored_t dst);
    /* verilator no_inline_task */
    logic [15:0] s;
    logic [15:0] d;
    logic [15:0] source_term;
    logic [15:0] dest_term;
    blend_eq_e equation;
    s = src[16*channel+:16];
    d = dst[16*channel+:16];
    if (!state.enable) return s;
    equation = (channel == 3) ? state.eq_alpha : state.eq_rgb;
    source_term = fp16_mul(s, blend_factor_fp16((channel == 3) ? state.src_alpha : state.src_rgb,
                                                channel, src, dst, state.constant));
    dest_term = fp16_mul(d, blend_factor_fp16((channel == 3) ? state.dst_alpha : state.dst_rgb,
                                              channel, src, dst, state.constant));
    case (equation)
      BEQ_ADD: return fp16_add(source_term, dest_term);
      BEQ_SUB: return fp16_sub(source_term, dest_term);
      BEQ_REV_SUB: return fp16_sub(dest_term, source_term);
      BEQ_MIN: return fp16_select(s, d, 1'b0);
      default: return fp16_select(s, d, 1'b1);
    endcase
  endfunction

  // Result of one unorm channel at its precision B.
  function automatic int blend_channel_unorm(input blend_t state, input format_e fmt,
                                             input int channel, input color_t src,
                                             input stored_t dst);
    /* verilator no_inline_task */
    int bits;
    longint one;
    longint s;
    longint d;
    longint source_term;
    longint dest_term;
    blend_eq_e equation;
    bits = blend_precision(fmt, channel);
    one = (longint'(1) << bits) - 1;
    s = source_at(src, channel, bits);
    if (!state.enable) return int'(s);
    d = dest_at(fmt, dst, channel, bits);
    equation = (channel == 3) ? state.eq_alpha : state.eq_rgb;
    source_term = s * blend_factor((channel == 3) ? state.src_alpha : state.src_rgb, fmt, channel,
                                   bits, src, dst, state.constant);
    dest_term = d * blend_factor((channel == 3) ? state.dst_alpha : state.dst_rgb, fmt, channel,
                                 bits, src, dst, state.constant);
    case (equation)
      BEQ_ADD: begin
        longint value;
        value = blend_div(source_term + dest_term, bits);
        return int'((value > one) ? one : value);
      end
      BEQ_SUB: return int'(blend_div((source_term > dest_term) ? source_term - dest_term : 0, bits));
      BEQ_REV_SUB: return int'(blend_div((dest_term > source_term) ? dest_term - source_term : 0,
                                         bits));
      BEQ_MIN: return int'((s < d) ? s : d);
      default: return int'((s > d) ? s : d);
    endcase
  endfunction

  // Blends the source of one sample into its stored value. (x, y) is the sample's pixel.
  function automatic stored_t blend(input blend_t state, input format_e fmt, input color_t src,
                                    input stored_t dst, input int x, input int y);
    /* verilator no_inline_task */
    stored_t result;
    result = dst;
    for (int channel = 0; channel < 4; channel++) begin
      int position;
      int width;
      int value;
      channel_field(fmt, channel, position, width);
      if (width == 0 || !state.write_mask[channel]) continue;
      if (fmt == FMT_RGBA16F) value = int'(blend_channel_fp16(state, channel, src, dst));
      else begin
        value = blend_channel_unorm(state, fmt, channel, src, dst);
        if (is_srgb_channel(fmt, channel)) value = srgb_enc(value);
        else value = narrow(value, blend_precision(fmt, channel), width, state.dither, x, y);
      end
      result = channel_put(result, position, width, value);
    end
    return result;
  endfunction

  // RESOLVE
  function automatic stored_t resolve(input format_e fmt, input stored_t samples[4]);
    /* verilator no_inline_task */
    stored_t result;
    result = '0;
    for (int channel = 0; channel < 4; channel++) begin
      int position;
      int width;
      int sum;
      channel_field(fmt, channel, position, width);
      if (width == 0) continue;
      if (fmt == FMT_RGBA16F) begin
        logic [15:0] terms[4];
        for (int s = 0; s < 4; s++) terms[s] = 16'(channel_get(samples[s], position, width));
        result = channel_put(result, position, width, int'(fp16_sum(terms, 4, 2)));
      end else if (is_srgb_channel(fmt, channel)) begin
        sum = 2;
        for (int s = 0; s < 4; s++) sum += srgb_dec(channel_get(samples[s], position, width));
        result = channel_put(result, position, width, srgb_enc(sum >> 2));
      end else begin
        sum = 2;
        for (int s = 0; s < 4; s++) sum += channel_get(samples[s], position, width);
        result = channel_put(result, position, width, sum >> 2);
      end
    end
    return result;
  endfunction

  // TEXTURES
  function automatic int full_chain(input int width, input int height);
    /* verilator no_inline_task */
    int size;
    int levels;
    size = (width > height) ? width : height;
    levels = 1;
    while (size > 1) begin
      size = size >> 1;
      levels++;
    end
    return levels;
  endfunction

  function automatic addr_t tex_desc_addr(input addr_t desc_base, input int index);
    return desc_base + addr_t'(32 * index);
  endfunction

  function automatic bit tex_desc_decode(const ref image_t image, input addr_t desc_base,
                                         input int index, output tex_desc_t desc);
    /* verilator no_inline_task */
    logic [31:0] words[8];
    addr_t addr;
    addr = tex_desc_addr(desc_base, index);
    for (int i = 0; i < 8; i++) words[i] = image_word(image, addr + addr_t'(4 * i));
    desc.base = words[0];
    desc.width = int'(words[1][15:0]);
    desc.height = int'(words[1][31:16]);
    desc.format = words[2][3:0];
    desc.wrap_s = words[2][5:4];
    desc.wrap_t = words[2][7:6];
    desc.mag_linear = words[2][8];
    desc.min_linear = words[2][9];
    desc.mip_mode = words[2][11:10];
    desc.levels = int'(words[2][15:12]);
    desc.max_aniso = int'(words[2][20:16]);
    desc.min_lod = int'(words[3][7:0]);
    desc.max_lod = int'(words[3][15:8]);
    if (desc.base[5:0] != 6'd0) return 1'b0;
    if (desc.width < 1 || desc.width > 4096 || desc.height < 1 || desc.height > 4096) return 1'b0;
    if (desc.levels < 1 || desc.levels > full_chain(desc.width, desc.height)) return 1'b0;
    if (desc.wrap_s == 2'd3 || desc.wrap_t == 2'd3 || desc.mip_mode == 2'd3) return 1'b0;
    if (!(desc.max_aniso inside {1, 2, 4, 8, 16})) return 1'b0;
    if (desc.format > FMT_D24S8) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int level_size(input int size, input int level);
    int value;
    value = size >> level;
    return (value < 1) ? 1 : value;
  endfunction

  // Blocks of one level, across and down.
  function automatic int level_blocks_wide(input tex_desc_t desc, input int level);
    int block;
    block = tex_block_width(desc.format);
    return (level_size(desc.width, level) + block - 1) / block;
  endfunction

  function automatic int level_blocks_high(input tex_desc_t desc, input int level);
    int block;
    block = tex_block_height(desc.format);
    return (level_size(desc.height, level) + block - 1) / block;
  endfunction

  function automatic addr_t level_base(input tex_desc_t desc, input int level);
    addr_t addr;
    addr = desc.base;
    for (int l = 0; l < level; l++) begin
      addr += addr_t'(64 * level_blocks_wide(desc, l) * level_blocks_high(desc, l));
    end
    return addr;
  endfunction

  function automatic addr_t texel_addr(input tex_desc_t desc, input int level, input int x,
                                       input int y);
    int block_w;
    int block_h;
    block_w = tex_block_width(desc.format);
    block_h = tex_block_height(desc.format);
    return level_base(desc, level) +
           addr_t'(64 * ((y / block_h) * level_blocks_wide(desc, level) + x / block_w) +
                   tex_texel_bytes(desc.format) * (block_w * (y % block_h) + x % block_w));
  endfunction

  // Signed 16.16 of an FP32 value, rounded down, NaN and denormals as zero.
  function automatic longint fp32_to_fixed(input logic [31:0] value);
    /* verilator no_inline_task */
    int exponent;
    longint mant;
    longint magnitude;
    int shift;
    longint max_value;
    longint min_value;
    max_value = (longint'(1) << 31) - 1;
    min_value = -(longint'(1) << 31);
    exponent = int'(value[30:23]);
    mant = longint'({1'b1, value[22:0]});
    if (exponent == 0) return 0;
    if (exponent == 255) begin
      if (value[22:0] != 0) return 0;
      return value[31] ? min_value : max_value;
    end
    shift = exponent - 134;
    if (shift >= 0) begin
      if (shift >= 8) return value[31] ? min_value : max_value;
      magnitude = mant << shift;
      if (!value[31]) return (magnitude > max_value) ? max_value : magnitude;
      return (-magnitude < min_value) ? min_value : -magnitude;
    end
    shift = -shift;
    if (!value[31]) return (shift >= 32) ? 0 : (mant >> shift);
    if (shift >= 32) return -1;
    return -((mant + (longint'(1) << shift) - 1) >> shift);
  endfunction

  function automatic longint sat24(input longint value);
    if (value > 64'sh7F_FFFF) return 64'sh7F_FFFF;
    if (value < -64'sh80_0000) return -64'sh80_0000;
    return value;
  endfunction

  // Texel indices and weight along one axis.
  function automatic void wrap_axis(input logic [1:0] wrap, input longint coord, input int size,
                                    input bit linear, output int index0, output int index1,
                                    output int weight);
    /* verilator no_inline_task */
    longint fraction;
    longint scaled;
    longint shifted;
    fraction = coord & 64'hFFFF;
    case (wrap)
      WRAP_MIRROR: if (((coord >>> 16) & 1) != 0) fraction = 64'hFFFF - fraction;
      WRAP_CLAMP: fraction = (coord < 0) ? 0 : ((coord > 64'hFFFF) ? 64'hFFFF : coord);
      default: ;
    endcase
    scaled = fraction * longint'(size);
    if (!linear) begin
      index0 = int'(scaled >>> 16);
      index1 = index0;
      weight = 0;
      return;
    end
    shifted = scaled - 64'h8000;
    index0 = int'(shifted >>> 16);
    index1 = index0 + 1;
    weight = int'((shifted >>> 8) & 255);
    if (wrap == WRAP_REPEAT) begin
      if (index0 < 0) index0 = size - 1;
      if (index1 > size - 1) index1 = 0;
    end else begin
      if (index0 < 0) index0 = 0;
      if (index1 > size - 1) index1 = size - 1;
    end
  endfunction

  // Raw texel bits, the format's bytes only.
  function automatic logic [63:0] fetch_texel(const ref image_t image, input tex_desc_t desc,
                                              input int level, input int x, input int y);
    logic [63:0] value;
    addr_t addr;
    value = '0;
    addr = texel_addr(desc, level, x, y);
    for (int i = 0; i < tex_texel_bytes(desc.format); i++) begin
      value[8*i+:8] = image_byte(image, addr + addr_t'(i));
    end
    return value;
  endfunction

  // The texels that one probe reads on one level, with the bilinear weights.
  function automatic tex_taps_t sample_level(const ref image_t image, input tex_desc_t desc,
                                             input int level, input longint s, input longint t,
                                             input bit linear);
    /* verilator no_inline_task */
    tex_taps_t taps;
    int x[2];
    int y[2];
    wrap_axis(desc.wrap_s, s, level_size(desc.width, level), linear, x[0], x[1], taps.fu);
    wrap_axis(desc.wrap_t, t, level_size(desc.height, level), linear, y[0], y[1], taps.fv);
    taps.count = linear ? 4 : 1;
    for (int i = 0; i < taps.count; i++) begin
      taps.raw[i] = fetch_texel(image, desc, level, x[i & 1], y[i >> 1]);
    end
    return taps;
  endfunction

  // Filtered texels of one request on a valid descriptor.
  function automatic void tex_filter(const ref image_t image, input tex_desc_t desc,
                                     input bit explicit_lod, input logic signed [15:0] lod_in,
                                     input logic [3:0][31:0] s_in, input logic [3:0][31:0] t_in,
                                     output texels_t texel, output tex_trace_t trace);
    /* verilator no_inline_task */
    longint u[4];
    longint v[4];
    longint dux;
    longint dvx;
    longint duy;
    longint dvy;
    longint rmax;
    longint rmin;
    longint log_max;
    int aniso_limit;
    int log_probes;
    int lod;
    int levels;
    bit trilinear;
    longint lod_low;
    longint lod_high;
    longint lod_wide;
    for (int p = 0; p < 4; p++) begin
      trace.s_fixed[p] = fp32_to_fixed(s_in[p]);
      trace.t_fixed[p] = fp32_to_fixed(t_in[p]);
      u[p] = trace.s_fixed[p] * longint'(desc.width);
      v[p] = trace.t_fixed[p] * longint'(desc.height);
    end
    dux = sat24((u[1] - u[0]) >>> 8);
    dvx = sat24((v[1] - v[0]) >>> 8);
    duy = sat24((u[2] - u[0]) >>> 8);
    dvy = sat24((v[2] - v[0]) >>> 8);
    trace.rx = dux * dux + dvx * dvx;
    trace.ry = duy * duy + dvy * dvy;
    rmax = (trace.rx > trace.ry) ? trace.rx : trace.ry;
    rmin = (trace.rx > trace.ry) ? trace.ry : trace.rx;

    // Isotropic LOD and probes
    log_max = log2_fixed(64'(rmax));
    trace.lambda = (rmax == 0) ? -32768 : int'((log_max - 4096) >>> 1);
    trace.probes = 1;
    log_probes = 0;
    aniso_limit = desc.max_aniso;
    if (aniso_limit > int'(MaxAniso)) aniso_limit = int'(MaxAniso);
    if (aniso_limit > 1 && rmin != 0 && !explicit_lod) begin
      longint k;
      int limit_log;
      k = (log_max - log2_fixed(64'(rmin)) + 511) >> 9;
      limit_log = $clog2(aniso_limit);
      log_probes = (k < limit_log) ? int'(k) : limit_log;
      trace.probes = 1 << log_probes;
      trace.lambda = int'((log_max - 4096) >>> 1) - 256 * log_probes;
    end

    // Final LOD
    lod_wide = explicit_lod ? longint'(lod_in) : longint'(trace.lambda) + longint'(lod_in);
    lod_low = 16 * longint'(desc.min_lod);
    lod_high = 16 * longint'(desc.max_lod);
    if (lod_wide < lod_low) lod_wide = lod_low;
    if (lod_wide > lod_high) lod_wide = lod_high;
    lod = int'(lod_wide);
    trace.lod = lod;

    // Levels
    levels = desc.levels;
    trace.minify = lod > 0;
    trace.level0 = 0;
    trace.level1 = 0;
    trace.mip_weight = 0;
    if (!trace.minify) trace.linear = desc.mag_linear;
    else begin
      trace.linear = desc.min_linear;
      case (desc.mip_mode)
        MIP_NEAREST: begin
          trace.level0 = (lod + 128) >> 8;
          if (trace.level0 > levels - 1) trace.level0 = levels - 1;
          trace.level1 = trace.level0;
        end
        MIP_LINEAR: begin
          trace.level0 = lod >> 8;
          if (trace.level0 > levels - 1) trace.level0 = levels - 1;
          trace.level1 = (trace.level0 + 1 > levels - 1) ? levels - 1 : trace.level0 + 1;
          trace.mip_weight = (trace.level0 == levels - 1) ? 0 : (lod & 255);
        end
        default: ;
      endcase
    end
    trilinear = trace.minify && desc.mip_mode == MIP_LINEAR;
    trace.texels = 4 * (trace.linear ? 4 : 1) * (trilinear ? 2 : 1) * trace.probes;

    // Probes and levels
    for (int p = 0; p < 4; p++) begin
      longint sum[4];
      longint ds;
      longint dt;
      tex_fp16_acc_t half_acc[4];
      logic [7:0] stencil;
      ds = (trace.rx >= trace.ry) ? trace.s_fixed[1] - trace.s_fixed[0]
                                  : trace.s_fixed[2] - trace.s_fixed[0];
      dt = (trace.rx >= trace.ry) ? trace.t_fixed[1] - trace.t_fixed[0]
                                  : trace.t_fixed[2] - trace.t_fixed[0];
      stencil = '0;
      for (int c = 0; c < 4; c++) begin
        sum[c] = 0;
        half_acc[c].sum = 0;
        half_acc[c].nan = 1'b0;
        half_acc[c].pos_inf = 1'b0;
        half_acc[c].neg_inf = 1'b0;
      end
      for (int j = 0; j < trace.probes; j++) begin
        longint s;
        longint t;
        tex_taps_t taps[2];
        longint value[2][4];
        s = trace.s_fixed[p];
        t = trace.t_fixed[p];
        if (trace.probes > 1) begin
          s += (ds * longint'(2 * j + 1 - trace.probes)) >>> (log_probes + 1);
          t += (dt * longint'(2 * j + 1 - trace.probes)) >>> (log_probes + 1);
        end
        taps[0] = sample_level(image, desc, trace.level0, s, t, trace.linear);
        taps[1] = taps[0];
        if (trilinear) taps[1] = sample_level(image, desc, trace.level1, s, t, trace.linear);

        // The stencil of the first probe's texel on the first level
        if (j == 0) begin
          int nearest;
          nearest = 0;
          if (trace.linear) nearest = ((taps[0].fv >= 128) ? 2 : 0) + ((taps[0].fu >= 128) ? 1 : 0);
          stencil = taps[0].raw[nearest][31:24];
        end

        if (desc.format == FMT_RGBA16F) begin
          for (int l = 0; l < (trilinear ? 2 : 1); l++) begin
            longint level_weight;
            level_weight = !trilinear ? 256 : ((l == 0) ? 256 - trace.mip_weight : trace.mip_weight);
            for (int i = 0; i < taps[l].count; i++) begin
              for (int c = 0; c < 4; c++) begin
                tex_fp16_add(half_acc[c], taps[l].raw[i][16*c+:16],
                             level_weight * tex_tap_weight(taps[l], i));
              end
            end
          end
          continue;
        end

        tex_level_unorm(desc.format, taps[0], value[0]);
        if (trilinear) begin
          tex_level_unorm(desc.format, taps[1], value[1]);
          for (int c = 0; c < 4; c++) begin
            value[0][c] = (value[0][c] * (256 - trace.mip_weight) +
                           value[1][c] * trace.mip_weight + 128) >> 8;
          end
        end
        for (int c = 0; c < 4; c++) sum[c] += value[0][c];
      end

      // Results
      texel[p] = '0;
      if (desc.format == FMT_RGBA16F) begin
        for (int c = 0; c < 4; c++) texel[p][16*c+:16] = tex_fp16_result(half_acc[c], 24 + log_probes);
      end else if (desc.format == FMT_D24S8) begin
        texel[p][23:0] = 24'((sum[0] + trace.probes / 2) >> log_probes);
        texel[p][31:24] = stencil;
      end else begin
        for (int c = 0; c < 4; c++) begin
          texel[p][16*c+:16] = 16'(tex_widen((sum[c] + trace.probes / 2) >> log_probes,
                                             tex_filter_bits(desc.format, c), 16));
        end
      end
    end
  endfunction

  // One request as the texture unit answers it. Returns zero texels and valid = 0 for a bad
  // descriptor.
  function automatic void tex_lookup(const ref image_t image, input addr_t desc_base,
                                     input tex_req_t request, output texels_t texel,
                                     output int texels, output bit valid);
    /* verilator no_inline_task */
    tex_desc_t desc;
    tex_trace_t trace;
    texel = '0;
    texels = 0;
    valid = tex_desc_decode(image, desc_base, int'(request.desc), desc);
    if (!valid) return;
    tex_filter(image, desc, request.explicit_lod, request.lod, request.s, request.t, texel, trace);
    texels = trace.texels;
  endfunction

  // FAULTS
  function automatic void raise_fault(inout ref_result_t result, input fault_cause_e cause,
                                      input addr_t addr);
    if (result.fault_cause != FAULT_NONE) return;
    result.fault_cause = cause;
    result.fault_addr = addr;
    result.irq_status[1] = 1'b1;
  endfunction

  // PASS COMMAND
  function automatic bit pass_decode(input logic [31:0] words[16], input int unsigned ctx,
                                     output pass_t pass);
    /* verilator no_inline_task */
    pass = '0;
    pass.ctx = ctx_t'(ctx);
    pass.color_load = load_op_e'(words[0][9:8]);
    pass.depth_load = load_op_e'(words[0][11:10]);
    pass.color_store = words[0][12];
    pass.depth_store = words[0][13];
    pass.width = words[1][15:0];
    pass.height = words[1][31:16];
    pass.tile_table = words[2];
    pass.tex_desc_base = words[3];
    pass.state_base = words[4];
    pass.color_base = words[5];
    pass.color_pitch = words[6];
    pass.color_fmt = format_e'(words[7][3:0]);
    pass.depth_base = words[8];
    pass.clear_color = {words[11], words[9]};
    pass.clear_depth = words[10][23:0];
    pass.clear_stencil = words[10][31:24];
    if (words[0][9:8] == 2'd3 || words[0][11:10] == 2'd3) return 1'b0;
    if (pass.width < 1 || pass.width > 4096 || pass.height < 1 || pass.height > 4096) return 1'b0;
    if (words[7][3:0] >= FMT_D24S8) return 1'b0;
    if (pass.color_fmt != FMT_RGBA16F) pass.clear_color[63:32] = '0;
    pass.clear_color &= stored_mask(pass.color_fmt);
    if (pass.tile_table[5:0] != 0 || pass.tex_desc_base[5:0] != 0 || pass.state_base[5:0] != 0 ||
        pass.depth_base[5:0] != 0) return 1'b0;
    if (pass.color_base % (32 * format_bytes(pass.color_fmt)) != 0) return 1'b0;
    if (pass.color_pitch == 0 || pass.color_pitch % (32 * format_bytes(pass.color_fmt)) != 0) begin
      return 1'b0;
    end
    pass.tiles_x = 8'((int'(pass.width) + 31) / 32);
    pass.tiles_y = 8'((int'(pass.height) + 31) / 32);
    return 1'b1;
  endfunction

  // QUAD SHADING
  function automatic shader_quad_t quad_inputs(input pass_t pass, input rstate_t state,
                                               input logic [23:0] prim_id, input int tx,
                                               input int ty, input int qx, input int qy,
                                               input logic [15:0] coverage,
                                               input ref_plane_t iw_plane,
                                               input ref_plane_t p1_plane,
                                               input ref_plane_t p2_plane, input int exp_max);
    /* verilator no_inline_task */
    shader_quad_t quad;
    quad = '0;
    quad.ctx = pass.ctx;
    quad.program_id = state.shader.program_id;
    quad.constant = state.shader.constant;
    quad.prim_id = prim_id;
    quad.x = 16'(32 * tx + 2 * qx);
    quad.y = 16'(32 * ty + 2 * qy);
    quad.coverage = coverage;
    for (int p = 0; p < 4; p++) begin
      longint u;
      longint v;
      longint iw;
      longint p1;
      longint p2;
      longint mant;
      int exponent;
      longint b1;
      longint b2;
      u = 16 * longint'(2 * qx + (p & 1)) + 8;
      v = 16 * longint'(2 * qy + (p >> 1)) + 8;
      iw = plane_eval(iw_plane, u, v);
      p1 = plane_eval(p1_plane, u, v);
      p2 = plane_eval(p2_plane, u, v);
      if (iw == 0) begin
        quad.b1[p] = '0;
        quad.b2[p] = '0;
        quad.inv_w[p] = 32'h0;
      end else begin
        recip(64'(iw), mant, exponent);
        b1 = (p1 * mant) >> (exponent + 8);
        b2 = (p2 * mant) >> (exponent + 8);
        quad.b1[p] = 17'((b1 > 65536) ? 65536 : b1);
        quad.b2[p] = 17'((b2 > 65536) ? 65536 : b2);
        quad.inv_w[p] = iw_to_fp32(iw, exp_max);
      end
    end
    return quad;
  endfunction

  // Runs the program of a dispatched quad, with its texture request if any. Returns 0 when the
  // descriptor is bad, which faults the context.
  function automatic bit quad_shade(const ref image_t image, input pass_t pass,
                                    input shader_quad_t quad, output shader_ret_t ret,
                                    output int texels, output addr_t bad_desc);
    /* verilator no_inline_task */
    texels_t texel;
    bit valid;
    texel = '0;
    texels = 0;
    bad_desc = '0;
    if (uses_texture(quad.program_id)) begin
      tex_req_t request;
      request = texture_request(quad, '0);
      tex_lookup(image, pass.tex_desc_base, request, texel, texels, valid);
      if (!valid) begin
        bad_desc = tex_desc_addr(pass.tex_desc_base, int'(request.desc));
        ret = shade(quad, '0);
        return 1'b0;
      end
    end
    ret = shade(quad, texel);
    return 1'b1;
  endfunction

  // TRIANGLE
  typedef struct {
    longint a;
    longint b;
    longint c;
    bit     top_left;
  } ref_edge_t;

  // Draws one triangle record into the tile buffer, covering tile rows row_first to row_last.
  // Returns 0 on a fault.
  function automatic bit draw_triangle(ref image_t image, ref stored_t color[4096],
                                       ref logic [31:0] ds[4096], ref bit late_seen[256],
                                       input pass_t pass, input rstate_t state,
                                       input logic [31:0] rec[16], input int tx, input int ty,
                                       input int row_first, input int row_last,
                                       inout ref_result_t result);
    /* verilator no_inline_task */
    longint vx[3];
    longint vy[3];
    longint vz[3];
    logic [31:0] vw[3];
    longint dx1;
    longint dy1;
    longint dx2;
    longint dy2;
    longint area;
    bit front;
    ref_edge_t edges[3];
    ref_plane_t z_plane;
    ref_plane_t iw_plane;
    ref_plane_t p1_plane;
    ref_plane_t p2_plane;
    longint origin_x;
    longint origin_y;
    int exp_max;
    longint mw[3];
    zs_state_t zs;
    bit late_state;
    longint min_x;
    longint max_x;
    longint min_y;
    longint max_y;
    int qx0;
    int qx1;
    int qy0;
    int qy1;
    int clip_x0;
    int clip_x1;
    int clip_y0;
    int clip_y1;

    for (int i = 0; i < 3; i++) begin
      vx[i] = longint'(signed'(rec[1+4*i][23:0]));
      vy[i] = longint'(signed'(rec[2+4*i][23:0]));
      vz[i] = longint'(rec[3+4*i][23:0]);
      vw[i] = rec[4+4*i];
    end

    // Area and culling
    dx1 = vx[1] - vx[0];
    dy1 = vy[1] - vy[0];
    dx2 = vx[2] - vx[0];
    dy2 = vy[2] - vy[0];
    area = dx1 * dy2 - dx2 * dy1;
    front = (area < 0 && state.front_ccw) || (area > 0 && !state.front_ccw);
    if (area == 0 || state.cull == CULL_ALL || (state.cull == CULL_BACK && !front) ||
        (state.cull == CULL_FRONT && front)) begin
      result.triangles_culled++;
      return 1'b1;
    end

    // Edges
    for (int e = 0; e < 3; e++) begin
      int va;
      int vb;
      va = (e + 1) % 3;
      vb = (e + 2) % 3;
      edges[e].a = -(vy[vb] - vy[va]);
      edges[e].b = vx[vb] - vx[va];
      edges[e].c = -(edges[e].a * vx[va] + edges[e].b * vy[va]);
      if (area < 0) begin
        edges[e].a = -edges[e].a;
        edges[e].b = -edges[e].b;
        edges[e].c = -edges[e].c;
      end
      edges[e].top_left = edges[e].a > 0 || (edges[e].a == 0 && edges[e].b > 0);
    end

    // Planes
    origin_x = vx[0] - 8192 * longint'(tx);
    origin_y = vy[0] - 8192 * longint'(ty);
    z_plane = plane_setup(vz[0], vz[1], vz[2], dx1, dy1, dx2, dy2, area, origin_x, origin_y);
    exp_max = 0;
    for (int i = 0; i < 3; i++) if (int'(vw[i][30:23]) > exp_max) exp_max = int'(vw[i][30:23]);
    for (int i = 0; i < 3; i++) begin
      int shift;
      shift = exp_max - int'(vw[i][30:23]);
      mw[i] = (shift >= 24) ? 0 : (longint'({1'b1, vw[i][22:0]}) >> shift);
    end
    iw_plane = plane_setup(mw[0], mw[1], mw[2], dx1, dy1, dx2, dy2, area, origin_x, origin_y);
    p1_plane = plane_setup(0, mw[1], 0, dx1, dy1, dx2, dy2, area, origin_x, origin_y);
    p2_plane = plane_setup(0, 0, mw[2], dx1, dy1, dx2, dy2, area, origin_x, origin_y);

    zs.z_test = state.z_test;
    zs.z_write = state.z_write;
    zs.z_func = state.z_func;
    zs.stencil_test = state.stencil_test;
    zs.face = front ? state.front : state.back;
    late_state = state.shader.discards || state.shader.writes_depth || state.shader.early_z_off;
    result.triangles_drawn++;

    // Pixel clip rectangle in the tile
    clip_x0 = 32 * tx;
    clip_y0 = 32 * ty + row_first;
    clip_x1 = 32 * tx + 31;
    clip_y1 = 32 * ty + row_last;
    if (clip_x1 > int'(pass.width) - 1) clip_x1 = int'(pass.width) - 1;
    if (clip_y1 > int'(pass.height) - 1) clip_y1 = int'(pass.height) - 1;
    if (state.scissor_en) begin
      if (clip_x0 < int'(state.scissor_x0)) clip_x0 = int'(state.scissor_x0);
      if (clip_y0 < int'(state.scissor_y0)) clip_y0 = int'(state.scissor_y0);
      if (clip_x1 > int'(state.scissor_x1) - 1) clip_x1 = int'(state.scissor_x1) - 1;
      if (clip_y1 > int'(state.scissor_y1) - 1) clip_y1 = int'(state.scissor_y1) - 1;
    end
    min_x = vx[0];
    max_x = vx[0];
    min_y = vy[0];
    max_y = vy[0];
    for (int i = 1; i < 3; i++) begin
      if (vx[i] < min_x) min_x = vx[i];
      if (vx[i] > max_x) max_x = vx[i];
      if (vy[i] < min_y) min_y = vy[i];
      if (vy[i] > max_y) max_y = vy[i];
    end
    if (longint'(clip_x0) < (min_x >>> 8)) clip_x0 = int'(min_x >>> 8);
    if (longint'(clip_x1) > (max_x >>> 8)) clip_x1 = int'(max_x >>> 8);
    if (longint'(clip_y0) < (min_y >>> 8)) clip_y0 = int'(min_y >>> 8);
    if (longint'(clip_y1) > (max_y >>> 8)) clip_y1 = int'(max_y >>> 8);
    if (clip_x0 > clip_x1 || clip_y0 > clip_y1) return 1'b1;
    qx0 = (clip_x0 - 32 * tx) >> 1;
    qx1 = (clip_x1 - 32 * tx) >> 1;
    qy0 = (clip_y0 - 32 * ty) >> 1;
    qy1 = (clip_y1 - 32 * ty) >> 1;

    // Quads
    for (int qy = qy0; qy <= qy1; qy++) begin
      for (int qx = qx0; qx <= qx1; qx++) begin
        logic [15:0] coverage;
        logic [15:0] left;
        logic [15:0] keep;
        int position;
        bit behind_late;
        bit dispatch_min;
        bit dispatch_max;
        bit hiz_may_cull;
        shader_quad_t quad;
        shader_ret_t ret;
        int texels;
        addr_t bad_desc;
        bit shaded;

        // Coverage
        coverage = '0;
        for (int p = 0; p < 4; p++) begin
          int px;
          int py;
          px = 32 * tx + 2 * qx + (p & 1);
          py = 32 * ty + 2 * qy + (p >> 1);
          if (px < clip_x0 || px > clip_x1 || py < clip_y0 || py > clip_y1) continue;
          for (int s = 0; s < 4; s++) begin
            longint sx;
            longint sy;
            bit is_inside;
            sx = 256 * longint'(px) + 16 * longint'(SampleX[s]);
            sy = 256 * longint'(py) + 16 * longint'(SampleY[s]);
            is_inside = 1'b1;
            for (int e = 0; e < 3; e++) begin
              longint value;
              value = edges[e].a * sx + edges[e].b * sy + edges[e].c;
              if (!(value > 0 || (value == 0 && edges[e].top_left))) is_inside = 1'b0;
            end
            coverage[4*p+s] = is_inside;
          end
        end
        if (coverage == '0) continue;
        result.samples_covered += $countones(coverage);

        position = 16 * qy + qx;
        behind_late = late_seen[position];
        if (late_state) late_seen[position] = 1'b1;
        quad = quad_inputs(pass, state, rec[0][31:8], tx, ty, qx, qy, coverage, iw_plane,
                           p1_plane, p2_plane, exp_max);

        // Early test
        left = coverage;
        if (!late_state) begin
          for (int i = 0; i < 16; i++) begin
            int index;
            longint depth;
            if (!coverage[i]) continue;
            index = 4 * (32 * (2 * qy + (i >> 3)) + 2 * qx + ((i >> 2) & 1)) + (i & 3);
            depth = plane_eval(z_plane, 16 * longint'(2 * qx + ((i >> 2) & 1)) +
                               longint'(SampleX[i & 3]),
                               16 * longint'(2 * qy + (i >> 3)) + longint'(SampleY[i & 3]));
            left[i] = depth_stencil(zs, 24'(depth), ds[index]);
          end
        end
        dispatch_min = late_state || left != '0;
        dispatch_max = dispatch_min || behind_late;
        if (!dispatch_max) continue;

        // A late quad whose every sample fails the depth test, with no stencil or depth
        // written, may be removed by HiZ before dispatch. It leaves the minimum count.
        hiz_may_cull = late_state && state.z_test && !state.stencil_test &&
                       !state.shader.writes_depth;
        for (int i = 0; i < 16 && hiz_may_cull; i++) begin
          int index;
          longint depth;
          if (!coverage[i]) continue;
          index = 4 * (32 * (2 * qy + (i >> 3)) + 2 * qx + ((i >> 2) & 1)) + (i & 3);
          depth = plane_eval(z_plane, 16 * longint'(2 * qx + ((i >> 2) & 1)) +
                             longint'(SampleX[i & 3]),
                             16 * longint'(2 * qy + (i >> 3)) + longint'(SampleY[i & 3]));
          if (compare(state.z_func, int'(depth), int'(ds[index][23:0]))) hiz_may_cull = 1'b0;
        end

        // Shader
        shaded = quad_shade(image, pass, quad, ret, texels, bad_desc);
        if (!shaded) begin
          raise_fault(result, FAULT_BAD_DESC, bad_desc);
          return 1'b0;
        end
        if (dispatch_min) begin
          result.quad_count_no_hiz++;
          result.texel_count_no_hiz += longint'(texels);
        end
        if (dispatch_min && !hiz_may_cull) begin
          result.quad_count_min++;
          result.texel_count_min += longint'(texels);
        end
        result.quad_count_max++;
        result.texel_count_max += longint'(texels);
        if (uses_texture(quad.program_id)) result.tex_requests++;
        if (!dispatch_min) continue;

        // Late test
        keep = left & ~ret.discard;
        if (late_state) begin
          for (int i = 0; i < 16; i++) begin
            int index;
            longint depth;
            if (!keep[i]) continue;
            index = 4 * (32 * (2 * qy + (i >> 3)) + 2 * qx + ((i >> 2) & 1)) + (i & 3);
            if (state.shader.writes_depth) depth = longint'(ret.depth[i >> 2]);
            else begin
              depth = plane_eval(z_plane, 16 * longint'(2 * qx + ((i >> 2) & 1)) +
                                 longint'(SampleX[i & 3]),
                                 16 * longint'(2 * qy + (i >> 3)) + longint'(SampleY[i & 3]));
            end
            keep[i] = depth_stencil(zs, 24'(depth), ds[index]);
          end
        end

        // Blend
        for (int i = 0; i < 16; i++) begin
          int index;
          if (!keep[i]) continue;
          index = 4 * (32 * (2 * qy + (i >> 3)) + 2 * qx + ((i >> 2) & 1)) + (i & 3);
          color[index] = blend(state.blend, pass.color_fmt, ret.color[i], color[index],
                               32 * tx + 2 * qx + ((i >> 2) & 1), 32 * ty + 2 * qy + (i >> 3));
          result.samples_blended++;
        end
      end
    end
    return 1'b1;
  endfunction

  // TILE
  function automatic addr_t depth_tile_addr(input pass_t pass, input int tile);
    return pass.depth_base + addr_t'(TileBytesDepth * tile);
  endfunction

  // Byte offset of a sample in a stored depth tile, from its pixel in the tile.
  function automatic int depth_offset(input int x, input int y, input int sample);
    return 64 * (16 * (y >> 1) + (x >> 1)) + 4 * (4 * (2 * (y & 1) + (x & 1)) + sample);
  endfunction

  function automatic addr_t color_addr(input pass_t pass, input int x, input int y);
    return pass.color_base + addr_t'(y) * pass.color_pitch +
           addr_t'(int'(format_bytes(pass.color_fmt)) * x);
  endfunction

  function automatic stored_t image_pixel(const ref image_t image, input pass_t pass, input int x,
                                          input int y);
    stored_t value;
    addr_t addr;
    value = '0;
    addr = color_addr(pass, x, y);
    for (int i = 0; i < int'(format_bytes(pass.color_fmt)); i++) begin
      value[8*i+:8] = image_byte(image, addr + addr_t'(i));
    end
    return value;
  endfunction

  function automatic void image_write_pixel(ref image_t image, input pass_t pass, input int x,
                                            input int y, input stored_t value);
    addr_t addr;
    addr = color_addr(pass, x, y);
    for (int i = 0; i < int'(format_bytes(pass.color_fmt)); i++) begin
      image[addr + addr_t'(i)] = value[8*i+:8];
    end
  endfunction

  // Widens the depth span of each 8x8 block of the tile, numbered 4 * (y / 8) + x / 8 in
  // pixels, to every depth the tile holds now.
  function automatic void depth_span_add(const ref logic [31:0] ds[4096],
                                         ref logic [23:0] span_lo[16],
                                         ref logic [23:0] span_hi[16]);
    for (int i = 0; i < 4096; i++) begin
      int block;
      block = 4 * ((i / 128) / 8) + ((i / 4) % 32) / 8;
      if (ds[i][23:0] < span_lo[block]) span_lo[block] = ds[i][23:0];
      if (ds[i][23:0] > span_hi[block]) span_hi[block] = ds[i][23:0];
    end
  endfunction

  // Prepares a tile and draws its stream up to record last_record (all of it when negative).
  // With span set, the depth span of each block takes in the prepared depths and every depth
  // written after each triangle.
  function automatic bit tile_draw(ref image_t image, ref stored_t color[4096],
                                   ref logic [31:0] ds[4096], input pass_t pass, input int tx,
                                   input int ty, input int row_first, input int row_last,
                                   input int last_record, input bit span,
                                   ref logic [23:0] span_lo[16], ref logic [23:0] span_hi[16],
                                   inout ref_result_t result);
    /* verilator no_inline_task */
    bit late_seen[256];
    int tile;
    addr_t entry;
    addr_t stream;
    int count;
    logic [31:0] words[16];
    rstate_t state;

    tile = ty * int'(pass.tiles_x) + tx;
    for (int i = 0; i < 256; i++) late_seen[i] = 1'b0;

    // Prepare
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        stored_t pixel;
        pixel = pass.clear_color;
        if (pass.color_load == LOAD_LOAD) pixel = image_pixel(image, pass, 32 * tx + x, 32 * ty + y);
        for (int s = 0; s < 4; s++) begin
          color[4*(32*y+x)+s] = pixel;
          if (pass.depth_load == LOAD_LOAD) begin
            ds[4*(32*y+x)+s] = image_word(image, depth_tile_addr(pass, tile) +
                                                 addr_t'(depth_offset(x, y, s)));
          end else begin
            ds[4*(32*y+x)+s] = {pass.clear_stencil, pass.clear_depth};
          end
        end
      end
    end

    // Stream
    entry = pass.tile_table + addr_t'(8 * tile);
    stream = image_word(image, entry);
    count = int'(image_word(image, entry + 4) & 32'hFFFF);
    image_read_record(image, pass.state_base, words);
    if (!state_valid(words)) begin
      raise_fault(result, FAULT_BAD_RECORD, pass.state_base);
      return 1'b0;
    end
    state = state_decode(words);
    if (count != 0 && stream[5:0] != 0) begin
      raise_fault(result, FAULT_BAD_RECORD, entry);
      return 1'b0;
    end
    if (span) begin
      for (int b = 0; b < 16; b++) begin
        span_lo[b] = 24'hFF_FFFF;
        span_hi[b] = 24'h0;
      end
      depth_span_add(ds, span_lo, span_hi);
    end
    for (int j = 0; j < count; j++) begin
      addr_t record_addr;
      logic [31:0] rec[16];
      bit last;
      if (last_record >= 0 && j > last_record) break;
      record_addr = stream + addr_t'(64 * j);
      image_read_record(image, record_addr, rec);
      last = (j == count - 1);
      case (rec[0][3:0])
        4'd1: begin
          if (last || !inv_w_valid(rec[4]) || !inv_w_valid(rec[8]) || !inv_w_valid(rec[12]))
          begin
            raise_fault(result, FAULT_BAD_RECORD, record_addr);
            return 1'b0;
          end
          if (!draw_triangle(image, color, ds, late_seen, pass, state, rec, tx, ty, row_first,
                             row_last, result)) begin
            return 1'b0;
          end
          if (span) depth_span_add(ds, span_lo, span_hi);
        end
        4'd2: begin
          addr_t state_addr;
          if (last) begin
            raise_fault(result, FAULT_BAD_RECORD, record_addr);
            return 1'b0;
          end
          state_addr = pass.state_base + addr_t'(64 * int'(rec[0][15:8]));
          image_read_record(image, state_addr, words);
          if (!state_valid(words)) begin
            raise_fault(result, FAULT_BAD_RECORD, state_addr);
            return 1'b0;
          end
          state = state_decode(words);
        end
        4'd3: begin
          if (!last) begin
            raise_fault(result, FAULT_BAD_RECORD, record_addr);
            return 1'b0;
          end
        end
        default: begin
          raise_fault(result, FAULT_BAD_RECORD, record_addr);
          return 1'b0;
        end
      endcase
    end
    return 1'b1;
  endfunction

  // Renders and stores one tile job, tile rows row_first to row_last (an RGBA16F half or the
  // whole tile). Returns 0 on a fault.
  function automatic bit render_tile(ref image_t image, input pass_t pass, input int tx,
                                     input int ty, input int row_first, input int row_last,
                                     inout ref_result_t result);
    /* verilator no_inline_task */
    stored_t color[4096];
    logic [31:0] ds[4096];
    logic [23:0] span_lo[16];
    logic [23:0] span_hi[16];
    int tile;

    tile = ty * int'(pass.tiles_x) + tx;
    if (!tile_draw(image, color, ds, pass, tx, ty, row_first, row_last, -1, 1'b0, span_lo,
                   span_hi, result)) begin
      return 1'b0;
    end

    // Store
    if (pass.color_store) begin
      for (int y = row_first; y <= row_last; y++) begin
        for (int x = 0; x < 32; x++) begin
          stored_t samples[4];
          if (32 * tx + x >= int'(pass.width) || 32 * ty + y >= int'(pass.height)) continue;
          for (int s = 0; s < 4; s++) samples[s] = color[4*(32*y+x)+s];
          image_write_pixel(image, pass, 32 * tx + x, 32 * ty + y,
                            resolve(pass.color_fmt, samples));
        end
      end
    end
    if (pass.depth_store) begin
      for (int y = row_first; y <= row_last; y++) begin
        for (int x = 0; x < 32; x++) begin
          for (int s = 0; s < 4; s++) begin
            image_write_word(image, depth_tile_addr(pass, tile) + addr_t'(depth_offset(x, y, s)),
                             ds[4*(32*y+x)+s]);
          end
        end
      end
    end
    result.tile_count++;
    return 1'b1;
  endfunction

  // PASSES
  // An RGBA16F tile is rendered as two jobs, rows 0 to 15 and then rows 16 to 31, each over
  // the whole stream.
  function automatic bit render_pass(ref image_t image, input pass_t pass,
                                     inout ref_result_t result);
    for (int ty = 0; ty < int'(pass.tiles_y); ty++) begin
      for (int tx = 0; tx < int'(pass.tiles_x); tx++) begin
        if (pass.color_fmt == FMT_RGBA16F) begin
          if (!render_tile(image, pass, tx, ty, 0, 15, result)) return 1'b0;
          if (!render_tile(image, pass, tx, ty, 16, 31, result)) return 1'b0;
        end else if (!render_tile(image, pass, tx, ty, 0, 31, result)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // HIZ BOUNDS
  // The depth span of each block of a tile of the pass from its clear or load through record
  // last_record of its stream, that record drawn whole. Bounds that the block's HiZ holds
  // at a cut in that record lie inside it.
  function automatic bit tile_depth_span(ref image_t image, input pass_t pass, input int tile,
                                         input int last_record, output logic [23:0] span_lo[16],
                                         output logic [23:0] span_hi[16]);
    /* verilator no_inline_task */
    stored_t color[4096];
    logic [31:0] ds[4096];
    ref_result_t result;
    result = result_init();
    return tile_draw(image, color, ds, pass, tile % int'(pass.tiles_x), tile / int'(pass.tiles_x),
                     0, 31, last_record, 1'b1, span_lo, span_hi, result);
  endfunction

  function automatic ref_result_t result_init();
    /* verilator no_inline_task */
    ref_result_t result;
    result.ring_tail = 0;
    result.irq_status = '0;
    result.tile_count = 0;
    result.quad_count_min = 0;
    result.quad_count_max = 0;
    result.quad_count_no_hiz = 0;
    result.texel_count_no_hiz = 0;
    result.texel_count_min = 0;
    result.texel_count_max = 0;
    result.fault_cause = FAULT_NONE;
    result.fault_addr = '0;
    result.passes = 0;
    result.triangles_drawn = 0;
    result.triangles_culled = 0;
    result.samples_covered = 0;
    result.samples_blended = 0;
    result.tex_requests = 0;
    return result;
  endfunction

  // Runs a context's ring from its tail up to its head, updating the image in place.
  function automatic ref_result_t run_context(ref image_t image, input ref_ctx_t ctx);
    /* verilator no_inline_task */
    ref_result_t result;
    int unsigned index;
    int unsigned entries;
    result = result_init();
    entries = 1 << ctx.ring_log2size;
    index = ctx.ring_tail;
    result.ring_tail = index;
    while (index != ctx.ring_head) begin
      addr_t entry;
      logic [31:0] words[16];
      entry = ctx.ring_base + addr_t'(64 * index);
      image_read_record(image, entry, words);
      case (words[0][7:0])
        8'h00: ;
        8'h01: begin
          pass_t pass;
          if (!pass_decode(words, ctx.ctx, pass)) begin
            raise_fault(result, FAULT_BAD_COMMAND, entry);
            return result;
          end
          if (!render_pass(image, pass, result)) return result;
          result.passes++;
          result.irq_status[0] = 1'b1;
        end
        default: begin
          raise_fault(result, FAULT_BAD_COMMAND, entry);
          return result;
        end
      endcase
      index = (index + 1) % entries;
      result.ring_tail = index;
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endpackage
