package chr_scene_pkg;

  // The model computes in plain integers and reads a few fields of wide records, so width
  // growth and unused bits are expected throughout.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  import chr_pkg::*;
  import chr_tb_pkg::*;
  import chr_ref_pkg::*;
  import chr_ref_tex_pkg::*;
  import chr_shader_pkg::*;

  localparam logic [31:0] FloatOne = 32'h3F80_0000;
  localparam int unsigned DepthMax = 32'h00FF_FFFF;

  // SCENE DESCRIPTION
  // Positions are signed 16.8 fixed point in 1/256 pixel.
  typedef struct {
    int          x;
    int          y;
    int unsigned z;
    logic [31:0] inv_w;
  } scene_vertex_t;

  typedef struct {
    scene_vertex_t v[3];
    int unsigned   state;  // state record index
    logic [23:0]   prim_id;
  } scene_tri_t;

  typedef struct {
    int unsigned width;
    int unsigned height;
    logic [3:0]  format;
    logic [1:0]  wrap_s;
    logic [1:0]  wrap_t;
    bit          mag_linear;
    bit          min_linear;
    logic [1:0]  mip_mode;
    int unsigned levels;  // 0: full chain
    int unsigned max_aniso;
    int unsigned min_lod;  // 4.4
    int unsigned max_lod;
    int unsigned pattern;  // 0 random, 1 level-coded checker, 2 FP16 specials, 3 byte codes,
                           // 4 RGB10A2 extremes
    int unsigned seed;
    addr_t       base;  // set by the builder
  } scene_texture_t;

  typedef struct {
    int unsigned    width;
    int unsigned    height;
    load_op_e       color_load;
    load_op_e       depth_load;
    bit             color_store;
    bit             depth_store;
    format_e        color_fmt;
    logic [31:0]    clear_color;
    logic [31:0]    clear_color_hi;  // RGBA16F: bits 63:32 of the clear color
    logic [23:0]    clear_depth;
    logic [7:0]     clear_stencil;
    rstate_t        states[$];
    scene_tri_t     tris[$];
    scene_texture_t textures[$];
    int unsigned    seed;          // target contents before the scene
    bit             reuse_targets; // render into the previous pass's color and depth
    bit             end_only_empty;  // empty tiles get a lone END record, not a zero count
    int unsigned    pitch_pad;     // extra 32-pixel units in the pitch
    int unsigned    nops_before;   // NOP entries ahead of the pass command
    logic [63:0]    color_preset[int];  // stored pixels by y * width + x, over the random fill
    // Layout, set by the builder
    addr_t          color_base;
    addr_t          color_pitch;
    addr_t          depth_base;
    addr_t          tile_table;
    addr_t          state_base;
    addr_t          tex_desc_base;
  } scene_pass_t;

  typedef struct {
    scene_pass_t passes[$];
    int unsigned ring_log2size;
    int unsigned ring_start;
    addr_t       heap_base;
    addr_t       heap_next;
    addr_t       ring_base;
  } scene_t;

  // HASHING
  function automatic logic [31:0] mix32(input logic [31:0] a, input logic [31:0] b);
    logic [63:0] z;
    z = {a, b} + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  // DEFAULTS
  function automatic stencil_face_t face_default();
    /* verilator no_inline_task */
    stencil_face_t face;
    face.func = CMP_ALWAYS;
    face.sfail = SOP_KEEP;
    face.zfail = SOP_KEEP;
    face.zpass = SOP_KEEP;
    face.ref_value = 8'h00;
    face.read_mask = 8'hFF;
    face.write_mask = 8'hFF;
    return face;
  endfunction

  // No tests, no culling, no blending, FLAT program with the given color.
  function automatic rstate_t state_default(input logic [31:0] color);
    /* verilator no_inline_task */
    rstate_t state;
    state = '0;
    state.z_func = CMP_ALWAYS;
    state.front = face_default();
    state.back = face_default();
    state.cull = CULL_NONE;
    state.blend.eq_rgb = BEQ_ADD;
    state.blend.eq_alpha = BEQ_ADD;
    state.blend.src_rgb = BF_ONE;
    state.blend.dst_rgb = BF_ZERO;
    state.blend.src_alpha = BF_ONE;
    state.blend.dst_alpha = BF_ZERO;
    state.blend.write_mask = 4'hF;
    state.scissor_x1 = 16'hFFFF;
    state.scissor_y1 = 16'hFFFF;
    state.shader.program_id = ProgFlat;
    state.shader.constant = color;
    return state;
  endfunction

  function automatic rstate_t state_additive(input logic [31:0] color);
    rstate_t state;
    state = state_default(color);
    state.blend.enable = 1'b1;
    state.blend.dst_rgb = BF_ONE;
    state.blend.dst_alpha = BF_ONE;
    return state;
  endfunction

  function automatic rstate_t state_depth(input logic [31:0] color, input cmp_func_e func,
                                          input bit write);
    rstate_t state;
    state = state_default(color);
    state.z_test = 1'b1;
    state.z_write = write;
    state.z_func = func;
    return state;
  endfunction

  function automatic scene_pass_t pass_default(input int unsigned width, input int unsigned height);
    /* verilator no_inline_task */
    scene_pass_t pass;
    pass.width = width;
    pass.height = height;
    pass.color_load = LOAD_CLEAR;
    pass.depth_load = LOAD_CLEAR;
    pass.color_store = 1'b1;
    pass.depth_store = 1'b1;
    pass.color_fmt = FMT_RGBA8;
    pass.clear_color = 32'hFF20_1008;
    pass.clear_color_hi = 32'h0;
    pass.clear_depth = 24'hFF_FFFF;
    pass.clear_stencil = 8'h00;
    pass.states.delete();
    pass.tris.delete();
    pass.textures.delete();
    pass.seed = 1;
    pass.reuse_targets = 1'b0;
    pass.end_only_empty = 1'b0;
    pass.pitch_pad = 0;
    pass.nops_before = 0;
    pass.color_preset.delete();
    pass.color_base = '0;
    pass.color_pitch = '0;
    pass.depth_base = '0;
    pass.tile_table = '0;
    pass.state_base = '0;
    pass.tex_desc_base = '0;
    return pass;
  endfunction

  function automatic scene_texture_t texture_default(input int unsigned width,
                                                     input int unsigned height);
    /* verilator no_inline_task */
    scene_texture_t texture;
    texture.width = width;
    texture.height = height;
    texture.format = FMT_RGBA8;
    texture.wrap_s = WRAP_REPEAT;
    texture.wrap_t = WRAP_REPEAT;
    texture.mag_linear = 1'b1;
    texture.min_linear = 1'b1;
    texture.mip_mode = MIP_NONE;
    texture.levels = 1;
    texture.max_aniso = 1;
    texture.min_lod = 0;
    texture.max_lod = 255;
    texture.pattern = 0;
    texture.seed = 7;
    texture.base = '0;
    return texture;
  endfunction

  function automatic scene_vertex_t vertex(input int x, input int y, input int unsigned z);
    scene_vertex_t v;
    v.x = x;
    v.y = y;
    v.z = z;
    v.inv_w = FloatOne;
    return v;
  endfunction

  // Triangle from pixel positions in 1/256 pixel and one depth.
  function automatic scene_tri_t triangle(input int x0, input int y0, input int x1, input int y1,
                                          input int x2, input int y2, input int unsigned z,
                                          input int unsigned state);
    scene_tri_t prim;
    prim.v[0] = vertex(x0, y0, z);
    prim.v[1] = vertex(x1, y1, z);
    prim.v[2] = vertex(x2, y2, z);
    prim.state = state;
    prim.prim_id = 24'h0;
    return prim;
  endfunction

  function automatic void add_triangle(inout scene_pass_t pass, input scene_tri_t prim);
    scene_tri_t copy;
    copy = prim;
    if (copy.prim_id == 0) copy.prim_id = 24'(pass.tris.size() + 1);
    pass.tris.push_back(copy);
  endfunction

  // Two triangles sharing the diagonal of a rectangle, in pixels.
  function automatic void add_rect(inout scene_pass_t pass, input int x0, input int y0,
                                   input int x1, input int y1, input int unsigned z,
                                   input int unsigned state);
    add_triangle(pass, triangle(256 * x0, 256 * y0, 256 * x1, 256 * y0, 256 * x1, 256 * y1, z,
                                state));
    add_triangle(pass, triangle(256 * x0, 256 * y0, 256 * x1, 256 * y1, 256 * x0, 256 * y1, z,
                                state));
  endfunction

  // ENCODING
  function automatic void face_encode(input stencil_face_t face, output logic [31:0] first,
                                      output logic [31:0] second);
    first = {8'h00, face.ref_value, 4'h0, 3'(face.zpass), 3'(face.zfail), 3'(face.sfail),
             3'(face.func)};
    second = {16'h0000, face.write_mask, face.read_mask};
  endfunction

  function automatic void state_encode(input rstate_t state, output logic [31:0] words[16]);
    /* verilator no_inline_task */
    for (int i = 0; i < 16; i++) words[i] = '0;
    words[0] = {21'h0, state.blend.dither, state.scissor_en, state.front_ccw, 2'(state.cull), state.stencil_test,
                3'(state.z_func), state.z_write, state.z_test};
    face_encode(state.front, words[1], words[2]);
    face_encode(state.back, words[3], words[4]);
    words[5] = {4'h0, state.blend.write_mask, 4'(state.blend.dst_alpha),
                4'(state.blend.src_alpha), 4'(state.blend.dst_rgb), 4'(state.blend.src_rgb),
                1'b0, 3'(state.blend.eq_alpha), 3'(state.blend.eq_rgb), state.blend.enable};
    words[6] = state.blend.constant;
    words[7] = {state.scissor_y0, state.scissor_x0};
    words[8] = {state.scissor_y1, state.scissor_x1};
    words[9] = {21'h0, state.shader.early_z_off, state.shader.writes_depth,
                state.shader.discards, state.shader.program_id};
    words[10] = state.shader.constant;
  endfunction

  function automatic void write_record(ref image_t image, input addr_t addr,
                                       input logic [31:0] words[16]);
    for (int i = 0; i < 16; i++) image_write_word(image, addr + addr_t'(4 * i), words[i]);
  endfunction

  function automatic void triangle_record(input scene_tri_t prim, output logic [31:0] words[16]);
    /* verilator no_inline_task */
    for (int i = 0; i < 16; i++) words[i] = '0;
    words[0] = {prim.prim_id, 8'h01};
    for (int i = 0; i < 3; i++) begin
      words[1+4*i] = {8'h00, 24'(prim.v[i].x)};
      words[2+4*i] = {8'h00, 24'(prim.v[i].y)};
      words[3+4*i] = {8'h00, 24'(prim.v[i].z)};
      words[4+4*i] = prim.v[i].inv_w;
    end
  endfunction

  function automatic void marker_record(input logic [3:0] kind, input logic [7:0] index,
                                        output logic [31:0] words[16]);
    for (int i = 0; i < 16; i++) words[i] = '0;
    words[0] = {16'h0000, index, 4'h0, kind};
  endfunction

  // HEAP
  function automatic addr_t heap_alloc(inout scene_t scene, input longint unsigned bytes,
                                       input int unsigned align);
    addr_t addr;
    addr = (scene.heap_next + addr_t'(align - 1)) & ~addr_t'(align - 1);
    scene.heap_next = addr + addr_t'(bytes);
    return addr;
  endfunction

  // BINNING
  function automatic bit touches_tile(input scene_tri_t prim, input int tx, input int ty);
    /* verilator no_inline_task */
    longint min_x;
    longint max_x;
    longint min_y;
    longint max_y;
    min_x = prim.v[0].x;
    max_x = prim.v[0].x;
    min_y = prim.v[0].y;
    max_y = prim.v[0].y;
    for (int i = 1; i < 3; i++) begin
      if (prim.v[i].x < min_x) min_x = prim.v[i].x;
      if (prim.v[i].x > max_x) max_x = prim.v[i].x;
      if (prim.v[i].y < min_y) min_y = prim.v[i].y;
      if (prim.v[i].y > max_y) max_y = prim.v[i].y;
    end
    return (max_x >>> 8) >= 32 * tx && (min_x >>> 8) <= 32 * tx + 31 &&
           (max_y >>> 8) >= 32 * ty && (min_y >>> 8) <= 32 * ty + 31;
  endfunction

  // TEXTURE LEVELS
  function automatic logic [63:0] texel_value(input scene_texture_t texture, input int level,
                                              input int x, input int y);
    logic [31:0] key;
    key = 32'((level << 26) ^ (y << 13) ^ x);
    if (texture.pattern == 1) begin
      logic [7:0] gray;
      gray = (((x ^ y) & 1) != 0) ? 8'hE0 : 8'h20;
      return {32'h0, 8'hFF, 8'(40 * level), gray, gray};
    end
    if (texture.pattern == 3) return code_texel_value(x, y);
    if (texture.pattern == 4) return extreme_texel_value(texture, key);
    if (texture.format == FMT_RGBA16F) return half_texel_value(texture, key);
    return {mix32(texture.seed ^ 32'h0F0F_0F0F, key), mix32(texture.seed, key)};
  endfunction

  function automatic void build_texture(ref image_t image, inout scene_t scene,
                                        inout scene_texture_t texture, input addr_t desc_addr);
    /* verilator no_inline_task */
    tex_desc_t desc;
    logic [31:0] words[8];
    int levels;
    longint unsigned bytes;
    levels = (texture.levels == 0) ? full_chain(texture.width, texture.height)
                                   : int'(texture.levels);
    desc.base = '0;
    desc.width = int'(texture.width);
    desc.height = int'(texture.height);
    desc.format = texture.format;
    bytes = 0;
    for (int l = 0; l < levels; l++) begin
      bytes += 64 * level_blocks_wide(desc, l) * level_blocks_high(desc, l);
    end
    texture.base = heap_alloc(scene, bytes, 64);
    desc.base = texture.base;
    for (int l = 0; l < levels; l++) begin
      for (int y = 0; y < level_size(texture.height, l); y++) begin
        for (int x = 0; x < level_size(texture.width, l); x++) begin
          logic [63:0] value;
          addr_t addr;
          value = texel_value(texture, l, x, y);
          addr = texel_addr(desc, l, x, y);
          for (int i = 0; i < tex_texel_bytes(texture.format); i++) begin
            image[addr + addr_t'(i)] = value[8*i+:8];
          end
        end
      end
    end
    words[0] = texture.base;
    words[1] = {16'(texture.height), 16'(texture.width)};
    words[2] = {11'h0, 5'(texture.max_aniso), 4'(levels), 2'(texture.mip_mode),
                texture.min_linear, texture.mag_linear, 2'(texture.wrap_t), 2'(texture.wrap_s),
                texture.format};
    words[3] = {16'h0, 8'(texture.max_lod), 8'(texture.min_lod)};
    for (int i = 4; i < 8; i++) words[i] = '0;
    for (int i = 0; i < 8; i++) image_write_word(image, desc_addr + addr_t'(4 * i), words[i]);
  endfunction

  // PASS
  function automatic void build_pass(ref image_t image, inout scene_t scene,
                                     inout scene_pass_t pass, input scene_pass_t previous,
                                     input bit has_previous, output logic [31:0] command[16]);
    /* verilator no_inline_task */
    int tiles_x;
    int tiles_y;
    int rows;
    int tile_row_bytes;
    logic [31:0] words[16];

    tiles_x = (int'(pass.width) + 31) / 32;
    tiles_y = (int'(pass.height) + 31) / 32;
    rows = 32 * tiles_y;
    tile_row_bytes = 32 * int'(format_bytes(pass.color_fmt));

    // Targets
    if (pass.reuse_targets && has_previous) begin
      pass.color_base = previous.color_base;
      pass.color_pitch = previous.color_pitch;
      pass.depth_base = previous.depth_base;
    end else begin
      pass.color_pitch = addr_t'(tile_row_bytes * (tiles_x + int'(pass.pitch_pad)));
      pass.color_base = heap_alloc(scene, longint'(pass.color_pitch) * rows, tile_row_bytes);
      pass.depth_base = heap_alloc(scene, longint'(TileBytesDepth) * tiles_x * tiles_y, 64);
      for (int unsigned offset = 0; offset < pass.color_pitch * rows; offset += 4) begin
        image_write_word(image, pass.color_base + offset, mix32(pass.seed, offset));
      end
      for (int unsigned offset = 0; offset < TileBytesDepth * tiles_x * tiles_y; offset += 4) begin
        image_write_word(image, pass.depth_base + offset, mix32(pass.seed ^ 32'h5A5A_0000, offset));
      end
    end
    foreach (pass.color_preset[i]) begin
      addr_t addr;
      addr = pass.color_base + addr_t'(i / int'(pass.width)) * pass.color_pitch +
             addr_t'(int'(format_bytes(pass.color_fmt)) * (i % int'(pass.width)));
      for (int b = 0; b < int'(format_bytes(pass.color_fmt)); b++) begin
        image[addr + addr_t'(b)] = pass.color_preset[i][8*b+:8];
      end
    end

    // States
    if (pass.states.size() == 0) pass.states.push_back(state_default(32'hFFFF_FFFF));
    pass.state_base = heap_alloc(scene, 64 * pass.states.size(), 64);
    foreach (pass.states[i]) begin
      state_encode(pass.states[i], words);
      write_record(image, pass.state_base + addr_t'(64 * i), words);
    end

    // Textures
    pass.tex_desc_base = heap_alloc(scene, 32 * (pass.textures.size() + 1), 64);
    foreach (pass.textures[i]) begin
      build_texture(image, scene, pass.textures[i], pass.tex_desc_base + addr_t'(32 * i));
    end

    // Tile table and streams
    pass.tile_table = heap_alloc(scene, 8 * tiles_x * tiles_y, 64);
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        int tile;
        int members[$];
        int records;
        int unsigned current;
        addr_t stream;
        addr_t entry;
        tile = ty * tiles_x + tx;
        entry = pass.tile_table + addr_t'(8 * tile);
        foreach (pass.tris[i]) if (touches_tile(pass.tris[i], tx, ty)) members.push_back(i);
        if (members.size() == 0 && !pass.end_only_empty) begin
          image_write_word(image, entry, 32'h0);
          image_write_word(image, entry + 4, 32'h0);
          continue;
        end

        // Count records first, then write them
        records = 1;
        current = 0;
        foreach (members[m]) begin
          if (pass.tris[members[m]].state != current) begin
            records++;
            current = pass.tris[members[m]].state;
          end
          records++;
        end
        stream = heap_alloc(scene, 64 * records, 64);
        image_write_word(image, entry, stream);
        image_write_word(image, entry + 4, 32'(records));
        current = 0;
        foreach (members[m]) begin
          if (pass.tris[members[m]].state != current) begin
            current = pass.tris[members[m]].state;
            marker_record(4'd2, 8'(current), words);
            write_record(image, stream, words);
            stream += 64;
          end
          triangle_record(pass.tris[members[m]], words);
          write_record(image, stream, words);
          stream += 64;
        end
        marker_record(4'd3, 8'h00, words);
        write_record(image, stream, words);
      end
    end

    // Command
    for (int i = 0; i < 16; i++) command[i] = '0;
    command[0] = {18'h0, pass.depth_store, pass.color_store, 2'(pass.depth_load),
                  2'(pass.color_load), 8'h01};
    command[1] = {16'(pass.height), 16'(pass.width)};
    command[2] = pass.tile_table;
    command[3] = pass.tex_desc_base;
    command[4] = pass.state_base;
    command[5] = pass.color_base;
    command[6] = pass.color_pitch;
    command[7] = 32'(pass.color_fmt);
    command[8] = pass.depth_base;
    command[9] = pass.clear_color;
    command[10] = {pass.clear_stencil, pass.clear_depth};
    command[11] = pass.clear_color_hi;
  endfunction

  function automatic scene_t scene_new(input addr_t heap_base, input int unsigned ring_log2size);
    /* verilator no_inline_task */
    scene_t scene;
    scene.passes.delete();
    scene.ring_log2size = ring_log2size;
    scene.ring_start = 0;
    scene.heap_base = heap_base;
    scene.heap_next = heap_base;
    scene.ring_base = '0;
    return scene;
  endfunction

  // Writes the whole scene and returns the context's ring as the model and the registers need.
  function automatic ref_ctx_t build_scene(ref image_t image, inout scene_t scene,
                                           input int unsigned ctx);
    /* verilator no_inline_task */
    ref_ctx_t ring;
    int unsigned entries;
    int unsigned index;
    int unsigned used;
    logic [31:0] command[16];
    logic [31:0] nop[16];
    scene_pass_t previous;

    entries = 1 << scene.ring_log2size;
    scene.ring_base = heap_alloc(scene, 64 * entries, 64);
    for (int i = 0; i < 16; i++) nop[i] = '0;
    for (int unsigned i = 0; i < 64 * entries; i += 4) begin
      image_write_word(image, scene.ring_base + i, 32'h0);
    end
    index = scene.ring_start % entries;
    used = 0;
    foreach (scene.passes[p]) begin
      for (int unsigned n = 0; n < scene.passes[p].nops_before; n++) begin
        write_record(image, scene.ring_base + addr_t'(64 * index), nop);
        index = (index + 1) % entries;
      end
      build_pass(image, scene, scene.passes[p], previous, p > 0, command);
      write_record(image, scene.ring_base + addr_t'(64 * index), command);
      index = (index + 1) % entries;
      used += 1 + scene.passes[p].nops_before;
      previous = scene.passes[p];
    end
    if (used >= entries) $fatal(1, "scene needs %0d ring entries, the ring has %0d", used, entries);
    ring.ring_base = scene.ring_base;
    ring.ring_log2size = scene.ring_log2size;
    ring.ring_tail = scene.ring_start % entries;
    ring.ring_head = index;
    ring.ctx = ctx;
    return ring;
  endfunction

  // RANDOM SCENES
  typedef struct {
    int unsigned triangles;
    int unsigned states;
    int unsigned huge_percent;      // triangles far larger than the target
    int unsigned mesh_percent;      // strips of triangles sharing edges
    int unsigned snap_percent;      // vertices on sample positions
    bit          use_depth_programs; // DISCARD and DEPTH programs
    bit          use_textures;
    bit          use_stencil;
    bit          use_blend;
    int unsigned max_size;          // pixels, ordinary triangles
  } random_options_t;

  function automatic random_options_t random_options_default();
    /* verilator no_inline_task */
    random_options_t options;
    options.triangles = 40;
    options.states = 4;
    options.huge_percent = 5;
    options.mesh_percent = 30;
    options.snap_percent = 30;
    options.use_depth_programs = 1'b1;
    options.use_textures = 1'b0;
    options.use_stencil = 1'b1;
    options.use_blend = 1'b1;
    options.max_size = 40;
    return options;
  endfunction

  function automatic logic [31:0] random_inv_w(inout rng_t rng);
    logic [31:0] value;
    value = rng_next(rng);
    value[31] = 1'b0;
    value[30:23] = 8'(rng_range(rng, 121, 130));
    return value;
  endfunction

  function automatic stencil_face_t random_face(inout rng_t rng);
    /* verilator no_inline_task */
    stencil_face_t face;
    face.func = cmp_func_e'(rng_range(rng, 0, 7));
    face.sfail = stencil_op_e'(rng_range(rng, 0, 7));
    face.zfail = stencil_op_e'(rng_range(rng, 0, 7));
    face.zpass = stencil_op_e'(rng_range(rng, 0, 7));
    face.ref_value = 8'(rng_range(rng, 0, 3));
    face.read_mask = rng_percent(rng, 50) ? 8'hFF : 8'(rng_next(rng));
    face.write_mask = rng_percent(rng, 50) ? 8'hFF : 8'(rng_next(rng));
    return face;
  endfunction

  function automatic rstate_t random_state(inout rng_t rng, input random_options_t options,
                                           input int unsigned width, input int unsigned height,
                                           input int unsigned textures);
    /* verilator no_inline_task */
    rstate_t state;
    int unsigned program_pick;
    state = state_default(rng_next(rng));
    state.z_test = rng_percent(rng, 70);
    state.z_write = rng_percent(rng, 70);
    state.z_func = cmp_func_e'(rng_percent(rng, 50) ? CMP_LESS : rng_range(rng, 0, 7));
    state.cull = cull_e'(rng_percent(rng, 70) ? CULL_NONE : rng_range(rng, 1, 2));
    state.front_ccw = rng_percent(rng, 50);
    if (options.use_stencil && rng_percent(rng, 40)) begin
      state.stencil_test = 1'b1;
      state.front = random_face(rng);
      state.back = random_face(rng);
    end
    if (rng_percent(rng, 20)) begin
      state.scissor_en = 1'b1;
      state.scissor_x0 = 16'(rng_range(rng, 0, width));
      state.scissor_y0 = 16'(rng_range(rng, 0, height));
      state.scissor_x1 = 16'(rng_range(rng, state.scissor_x0, width + 8));
      state.scissor_y1 = 16'(rng_range(rng, state.scissor_y0, height + 8));
    end
    if (options.use_blend && rng_percent(rng, 50)) begin
      state.blend.enable = 1'b1;
      state.blend.eq_rgb = blend_eq_e'(rng_range(rng, 0, 4));
      state.blend.eq_alpha = blend_eq_e'(rng_range(rng, 0, 4));
      state.blend.src_rgb = blend_factor_e'(rng_range(rng, 0, 14));
      state.blend.dst_rgb = blend_factor_e'(rng_range(rng, 0, 14));
      state.blend.src_alpha = blend_factor_e'(rng_range(rng, 0, 14));
      state.blend.dst_alpha = blend_factor_e'(rng_range(rng, 0, 14));
      state.blend.constant = rng_next(rng);
    end
    if (rng_percent(rng, 15)) state.blend.write_mask = 4'(rng_next(rng));
    program_pick = rng_range(rng, 0, 9);
    if (program_pick < 3) state.shader.program_id = ProgFlat;
    else if (program_pick < 6) state.shader.program_id = ProgBary;
    else if (program_pick < 8 && options.use_depth_programs) begin
      state.shader.program_id = ProgDiscard;
      state.shader.discards = 1'b1;
    end else if (options.use_depth_programs) begin
      state.shader.program_id = ProgDepth;
      state.shader.writes_depth = rng_percent(rng, 70);
      state.shader.constant[31:24] = 8'(rng_next(rng));
    end
    if (options.use_textures && textures != 0 && rng_percent(rng, 40)) begin
      state.shader.program_id = ProgTexture;
      state.shader.discards = 1'b0;
      state.shader.writes_depth = 1'b0;
      state.shader.constant = '0;
      state.shader.constant[7:0] = 8'(rng_range(rng, 0, textures - 1));
      state.shader.constant[11:8] = 4'(rng_range(rng, 3, 7));
      state.shader.constant[15:12] = 4'(rng_range(rng, 3, 7));
      state.shader.constant[23:16] = 8'(rng_range(rng, 0, 32) - 16);
      state.shader.constant[24] = rng_percent(rng, 15);
      state.shader.constant[25] = rng_percent(rng, 20);
      state.shader.constant[26] = rng_percent(rng, 20);
    end
    if (rng_percent(rng, 15)) state.shader.early_z_off = 1'b1;
    return state;
  endfunction

  function automatic int random_coord(inout rng_t rng, input int unsigned limit, input bit snap);
    int pixel;
    pixel = int'(rng_range(rng, 0, limit + 16)) - 8;
    if (snap) return 256 * pixel + 16 * int'(2 + 4 * rng_range(rng, 0, 3));
    return 256 * pixel + int'(rng_range(rng, 0, 255));
  endfunction

  function automatic scene_pass_t random_pass(input int unsigned seed, input int unsigned width,
                                              input int unsigned height,
                                              input random_options_t options);
    /* verilator no_inline_task */
    scene_pass_t pass;
    rng_t rng;
    rng = rng_seed(seed, 32'h5CE7E);
    pass = pass_default(width, height);
    pass.seed = seed;
    pass.clear_color = rng_next(rng);
    pass.clear_depth = 24'(rng_percent(rng, 70) ? DepthMax : rng_next(rng));
    pass.clear_stencil = 8'(rng_range(rng, 0, 3));
    if (options.use_textures) begin
      for (int i = 0; i < 2; i++) begin
        scene_texture_t texture;
        int unsigned texture_width;
        texture_width = rng_range(rng, 1, 70);
        texture = texture_default(texture_width, rng_range(rng, 1, 70));
        texture.wrap_s = 2'(rng_range(rng, 0, 2));
        texture.wrap_t = 2'(rng_range(rng, 0, 2));
        texture.mag_linear = rng_percent(rng, 50);
        texture.min_linear = rng_percent(rng, 50);
        texture.mip_mode = 2'(rng_range(rng, 0, 2));
        texture.levels = 0;
        texture.seed = rng_next(rng);
        pass.textures.push_back(texture);
      end
    end
    for (int unsigned i = 0; i < options.states; i++) begin
      pass.states.push_back(random_state(rng, options, width, height, pass.textures.size()));
    end
    while (pass.tris.size() < options.triangles) begin
      scene_tri_t prim;
      int unsigned state;
      bit snap;
      state = rng_range(rng, 0, options.states - 1);
      snap = rng_percent(rng, options.snap_percent);
      if (rng_percent(rng, options.huge_percent)) begin
        for (int i = 0; i < 3; i++) begin
          prim.v[i].x = 256 * (int'(rng_range(rng, 0, 8 * width)) - int'(4 * width));
          prim.v[i].y = 256 * (int'(rng_range(rng, 0, 8 * height)) - int'(4 * height));
        end
      end else begin
        int cx;
        int cy;
        cx = random_coord(rng, width, snap);
        cy = random_coord(rng, height, snap);
        for (int i = 0; i < 3; i++) begin
          prim.v[i].x = cx + int'(rng_range(rng, 0, 512 * options.max_size)) -
                       int'(256 * options.max_size);
          prim.v[i].y = cy + int'(rng_range(rng, 0, 512 * options.max_size)) -
                       int'(256 * options.max_size);
          if (snap) begin
            prim.v[i].x = (prim.v[i].x & ~255) + 16 * int'(2 + 4 * rng_range(rng, 0, 3));
            prim.v[i].y = (prim.v[i].y & ~255) + 16 * int'(2 + 4 * rng_range(rng, 0, 3));
          end
        end
      end
      for (int i = 0; i < 3; i++) begin
        prim.v[i].z = rng_next(rng) & DepthMax;
        prim.v[i].inv_w = random_inv_w(rng);
      end
      prim.state = state;
      prim.prim_id = 24'(rng_next(rng));
      pass.tris.push_back(prim);

      // A strip of neighbours, each sharing an edge with the last
      if (rng_percent(rng, options.mesh_percent)) begin
        int unsigned strip;
        strip = rng_range(rng, 1, 6);
        for (int unsigned n = 0; n < strip && pass.tris.size() < options.triangles; n++) begin
          scene_tri_t next;
          scene_tri_t last;
          last = pass.tris[pass.tris.size() - 1];
          next = last;
          next.v[0] = last.v[1];
          next.v[1] = last.v[2];
          next.v[2].x = last.v[1].x + last.v[2].x - last.v[0].x;
          next.v[2].y = last.v[1].y + last.v[2].y - last.v[0].y;
          next.v[2].z = rng_next(rng) & DepthMax;
          next.v[2].inv_w = random_inv_w(rng);
          next.prim_id = 24'(rng_next(rng));
          pass.tris.push_back(next);
        end
      end
    end
    return pass;
  endfunction

  // Text scene files: one command per line, '#' starts a comment.
  //   pass W H [key=value ...]      starts a pass
  //   state [key=value ...]         appends a state record to the pass
  //   tri S x0 y0 x1 y1 x2 y2 [z0 z1 z2]   positions in 1/256 pixel, state record S
  //   rect S x0 y0 x1 y1 z          two triangles over a pixel rectangle
  //   texture W H [key=value ...]   appends a texture descriptor
  function automatic longint parse_number(input string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") return longint'(text.substr(2, text.len() - 1).atohex());
    if (text.len() > 1 && text[0] == "-") return -longint'(text.substr(1, text.len() - 1).atoi());
    return longint'(text.atoi());
  endfunction

  function automatic void split_words(input string line, output string words[$]);
    /* verilator no_inline_task */
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") break;
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic bit split_pair(input string word, output string key, output longint value);
    /* verilator no_inline_task */
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] == "=") begin
        key = word.substr(0, i - 1);
        value = parse_number(word.substr(i + 1, word.len() - 1));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit apply_face_key(inout stencil_face_t face, input string key,
                                        input longint value);
    /* verilator no_inline_task */
    case (key)
      "func": face.func = cmp_func_e'(value);
      "sfail": face.sfail = stencil_op_e'(value);
      "zfail": face.zfail = stencil_op_e'(value);
      "zpass": face.zpass = stencil_op_e'(value);
      "ref": face.ref_value = 8'(value);
      "read_mask": face.read_mask = 8'(value);
      "write_mask": face.write_mask = 8'(value);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit apply_state_key(inout rstate_t state, input string key,
                                         input longint value);
    /* verilator no_inline_task */
    if (key.len() > 6 && key.substr(0, 5) == "front_") begin
      return apply_face_key(state.front, key.substr(6, key.len() - 1), value);
    end
    if (key.len() > 5 && key.substr(0, 4) == "back_") begin
      return apply_face_key(state.back, key.substr(5, key.len() - 1), value);
    end
    if (key.len() > 5 && key.substr(0, 4) == "both_") begin
      void'(apply_face_key(state.front, key.substr(5, key.len() - 1), value));
      return apply_face_key(state.back, key.substr(5, key.len() - 1), value);
    end
    case (key)
      "z_test": state.z_test = value[0];
      "z_write": state.z_write = value[0];
      "z_func": state.z_func = cmp_func_e'(value);
      "stencil_test": state.stencil_test = value[0];
      "cull": state.cull = cull_e'(value);
      "front_ccw": state.front_ccw = value[0];
      "scissor_en": state.scissor_en = value[0];
      "scissor_x0": state.scissor_x0 = 16'(value);
      "scissor_y0": state.scissor_y0 = 16'(value);
      "scissor_x1": state.scissor_x1 = 16'(value);
      "scissor_y1": state.scissor_y1 = 16'(value);
      "blend": state.blend.enable = value[0];
      "eq_rgb": state.blend.eq_rgb = blend_eq_e'(value);
      "eq_alpha": state.blend.eq_alpha = blend_eq_e'(value);
      "src_rgb": state.blend.src_rgb = blend_factor_e'(value);
      "dst_rgb": state.blend.dst_rgb = blend_factor_e'(value);
      "src_alpha": state.blend.src_alpha = blend_factor_e'(value);
      "dst_alpha": state.blend.dst_alpha = blend_factor_e'(value);
      "color_mask": state.blend.write_mask = 4'(value);
      "dither": state.blend.dither = value[0];
      "blend_constant": state.blend.constant = 32'(value);
      "program": state.shader.program_id = 8'(value);
      "constant": state.shader.constant = 32'(value);
      "discards": state.shader.discards = value[0];
      "writes_depth": state.shader.writes_depth = value[0];
      "early_z_off": state.shader.early_z_off = value[0];
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit apply_pass_key(inout scene_pass_t pass, input string key,
                                        input longint value);
    /* verilator no_inline_task */
    case (key)
      "color_load": pass.color_load = load_op_e'(value);
      "depth_load": pass.depth_load = load_op_e'(value);
      "color_store": pass.color_store = value[0];
      "depth_store": pass.depth_store = value[0];
      "format": pass.color_fmt = format_e'(value);
      "clear_color": pass.clear_color = 32'(value);
      "clear_color_hi": pass.clear_color_hi = 32'(value);
      "clear_depth": pass.clear_depth = 24'(value);
      "clear_stencil": pass.clear_stencil = 8'(value);
      "seed": pass.seed = 32'(value);
      "reuse": pass.reuse_targets = value[0];
      "end_only_empty": pass.end_only_empty = value[0];
      "pitch_pad": pass.pitch_pad = 32'(value);
      "nops": pass.nops_before = 32'(value);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit apply_texture_key(inout scene_texture_t texture, input string key,
                                           input longint value);
    /* verilator no_inline_task */
    case (key)
      "format": texture.format = 4'(value);
      "wrap_s": texture.wrap_s = 2'(value);
      "wrap_t": texture.wrap_t = 2'(value);
      "mag_linear": texture.mag_linear = value[0];
      "min_linear": texture.min_linear = value[0];
      "mip": texture.mip_mode = 2'(value);
      "levels": texture.levels = 32'(value);
      "max_aniso": texture.max_aniso = 32'(value);
      "min_lod": texture.min_lod = 32'(value);
      "max_lod": texture.max_lod = 32'(value);
      "pattern": texture.pattern = 32'(value);
      "seed": texture.seed = 32'(value);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Appends the passes of a scene file. Returns the number of errors found.
  function automatic int unsigned load_scene_file(input string path, inout scene_t scene);
    /* verilator no_inline_task */
    int file;
    string line;
    string words[$];
    int unsigned errors;
    int line_number;
    scene_pass_t pass;
    bit open_pass;
    errors = 0;
    open_pass = 1'b0;
    line_number = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open scene file %s", path);
      return 1;
    end
    while ($fgets(line, file) != 0) begin
      string key;
      longint value;
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words[0] == "pass" && words.size() >= 3) begin
        if (open_pass) scene.passes.push_back(pass);
        pass = pass_default(32'(parse_number(words[1])), 32'(parse_number(words[2])));
        open_pass = 1'b1;
        for (int i = 3; i < words.size(); i++) begin
          if (!split_pair(words[i], key, value) || !apply_pass_key(pass, key, value)) errors++;
        end
      end else if (!open_pass) begin
        errors++;
      end else if (words[0] == "state") begin
        rstate_t state;
        state = state_default(32'hFFFF_FFFF);
        for (int i = 1; i < words.size(); i++) begin
          if (!split_pair(words[i], key, value) || !apply_state_key(state, key, value)) errors++;
        end
        pass.states.push_back(state);
      end else if (words[0] == "tri" && (words.size() == 8 || words.size() == 11)) begin
        scene_tri_t prim;
        for (int i = 0; i < 3; i++) begin
          prim.v[i] = vertex(int'(parse_number(words[2+2*i])), int'(parse_number(words[3+2*i])),
                            (words.size() == 11) ? 32'(parse_number(words[8+i])) : 32'h80_0000);
        end
        prim.state = 32'(parse_number(words[1]));
        prim.prim_id = 24'h0;
        add_triangle(pass, prim);
      end else if (words[0] == "rect" && words.size() == 7) begin
        add_rect(pass, int'(parse_number(words[2])), int'(parse_number(words[3])),
                 int'(parse_number(words[4])), int'(parse_number(words[5])),
                 32'(parse_number(words[6])), 32'(parse_number(words[1])));
      end else if (words[0] == "texture" && words.size() >= 3) begin
        scene_texture_t texture;
        texture = texture_default(32'(parse_number(words[1])), 32'(parse_number(words[2])));
        for (int i = 3; i < words.size(); i++) begin
          if (!split_pair(words[i], key, value) || !apply_texture_key(texture, key, value)) begin
            errors++;
          end
        end
        pass.textures.push_back(texture);
      end else begin
        errors++;
      end
      if (errors != 0) begin
        $error("%s:%0d: cannot parse \"%s\"", path, line_number, line);
        break;
      end
    end
    $fclose(file);
    if (open_pass) scene.passes.push_back(pass);
    return errors;
  endfunction

  // TEXTURE FORMATS
  // RGBA16F texels: finite values over the whole range, or with pattern 2 a mix of NaN, both
  // infinities, both zeros, denormals and values near the smallest normal.
  function automatic logic [63:0] half_texel_value(input scene_texture_t texture,
                                                   input logic [31:0] key);
    /* verilator no_inline_task */
    logic [63:0] value;
    for (int c = 0; c < 4; c++) begin
      logic [31:0] h;
      h = mix32(texture.seed + 32'(c), key);
      if (texture.pattern != 2) value[16*c+:16] = {h[4], 5'(h[9:5] % 31), h[19:10]};
      else begin
        case (h[3:0])
          4'd0: value[16*c+:16] = {h[4], 5'h1F, h[15:7], 1'b1};
          4'd1: value[16*c+:16] = 16'h7C00;
          4'd2: value[16*c+:16] = 16'hFC00;
          4'd3: value[16*c+:16] = 16'h8000;
          4'd4: value[16*c+:16] = 16'h0000;
          4'd5, 4'd6, 4'd7, 4'd8, 4'd9: value[16*c+:16] = {h[4], 3'b000, h[6:5], h[16:7]};
          default: value[16*c+:16] = {h[4], 5'(h[9:5] % 31), h[19:10]};
        endcase
      end
    end
    return value;
  endfunction

  // Byte code x + 16y in R, its inverse in G, a scramble in B and the code in A.
  function automatic logic [63:0] code_texel_value(input int x, input int y);
    logic [7:0] code;
    code = 8'(x + 16 * y);
    return {32'h0, code, code ^ 8'h5A, ~code, code};
  endfunction

  // RGB10A2 fields at their ends and one step inside them.
  function automatic logic [63:0] extreme_texel_value(input scene_texture_t texture,
                                                      input logic [31:0] key);
    logic [31:0] h;
    logic [9:0] field[3];
    h = mix32(texture.seed, key);
    for (int c = 0; c < 3; c++) begin
      case (h[2*c+:2])
        2'd0: field[c] = 10'h000;
        2'd1: field[c] = 10'h3FF;
        2'd2: field[c] = 10'h001;
        default: field[c] = 10'h3FE;
      endcase
    end
    return {32'h0, h[7:6], field[2], field[1], field[0]};
  endfunction

  function automatic scene_texture_t texture_of_format(input int unsigned width,
                                                       input int unsigned height,
                                                       input logic [3:0] format,
                                                       input int unsigned seed);
    scene_texture_t texture;
    texture = texture_default(width, height);
    texture.format = format;
    texture.seed = seed;
    return texture;
  endfunction

  // FORMAT SCENES
  localparam logic [15:0] Fp16Specials[12] = '{16'h7C00, 16'hFC00, 16'h7E00, 16'hFD55, 16'h0000,
                                               16'h8000, 16'h0001, 16'h83FF, 16'h7BFF, 16'hFBFF,
                                               16'h0400, 16'h7A00};

  // Mostly moderate FP16 values (2^-6 to 4) of either sign, with a share of specials,
  // denormals and values near overflow.
  function automatic logic [15:0] random_fp16(inout rng_t rng, input int unsigned special_percent);
    logic [15:0] value;
    value = 16'(rng_next(rng));
    if (rng_percent(rng, special_percent)) begin
      if (rng_percent(rng, 50)) return Fp16Specials[rng_range(rng, 0, 11)];
      value[14:10] = rng_percent(rng, 50) ? 5'h00 : 5'h1E;
      return value;
    end
    value[14:10] = 5'(rng_range(rng, 9, 17));
    return value;
  endfunction

  function automatic logic [31:0] random_fp16_pair(inout rng_t rng,
                                                   input int unsigned special_percent);
    return {random_fp16(rng, special_percent), random_fp16(rng, special_percent)};
  endfunction

  // Fits a pass's states and triangles to its format. Unorm states dither at random. In an
  // RGBA16F pass FLAT states become WIDE with FP16 constants, and every triangle gets an FP16
  // value as the low half of its prim_id.
  function automatic void format_fit(inout scene_pass_t pass, inout rng_t rng,
                                     input int unsigned special_percent);
    /* verilator no_inline_task */
    foreach (pass.states[i]) begin
      if (pass.color_fmt != FMT_RGBA16F) begin
        pass.states[i].blend.dither = rng_percent(rng, 50);
      end else if (pass.states[i].shader.program_id == ProgFlat) begin
        pass.states[i].shader.program_id = ProgWide;
        pass.states[i].shader.constant = random_fp16_pair(rng, special_percent);
      end
    end
    if (pass.color_fmt == FMT_RGBA16F) begin
      foreach (pass.tris[i]) pass.tris[i].prim_id[15:0] = random_fp16(rng, special_percent);
      pass.clear_color = random_fp16_pair(rng, special_percent);
      pass.clear_color_hi = random_fp16_pair(rng, special_percent);
    end
  endfunction

  function automatic scene_pass_t format_random_pass(input int unsigned seed, input format_e fmt,
                                                     input int unsigned width,
                                                     input int unsigned height,
                                                     input random_options_t options);
    /* verilator no_inline_task */
    scene_pass_t pass;
    rng_t rng;
    rng = rng_seed(seed, 32'hF0F0);
    pass = random_pass(seed, width, height, options);
    pass.color_fmt = fmt;
    format_fit(pass, rng, 5);
    return pass;
  endfunction

  // Blend cells of one quad each over one loaded tile, sixteen to a row of 2x2 pixels, each with
  // a state of its own. Variant 0 runs count blocks of 15 cells, in which every factor takes each
  // of the four slots once under one RGB and one alpha equation of ADD, SUB and REV_SUB. Block b
  // pairs RGB source factor i with destination factor i + shift + b (mod 15), so passes whose
  // shift + b take every value mod 15 run every pair. Variant 1 runs count cells of random
  // factors with every equation and color mask in turn, and blending off in every third cell. A
  // cell of index 3 mod 4 is one triangle, so its quad is partly covered.
  function automatic scene_pass_t format_blend_pass(input int unsigned seed, input format_e fmt,
                                                    input int unsigned variant,
                                                    input int unsigned count,
                                                    input int unsigned shift,
                                                    input int unsigned special_percent);
    /* verilator no_inline_task */
    scene_pass_t pass;
    rng_t rng;
    int unsigned cells;
    rng = rng_seed(seed, 32'hB1E0 + variant);
    pass = pass_default(32, 32);
    pass.color_fmt = fmt;
    pass.seed = seed;
    pass.color_load = LOAD_LOAD;
    cells = (variant == 0) ? 15 * count : count;
    for (int k = 0; k < int'(cells); k++) begin
      rstate_t state;
      int block;
      int i;
      int x0;
      int y0;
      state = state_default(rng_next(rng));
      state.blend.enable = 1'b1;
      block = k / 15;
      i = k % 15;
      if (variant == 0) begin
        state.blend.src_rgb = blend_factor_e'(i);
        state.blend.dst_rgb = blend_factor_e'((i + int'(shift) + block) % 15);
        state.blend.src_alpha = blend_factor_e'((i + 4 + block) % 15);
        state.blend.dst_alpha = blend_factor_e'((2 * i + 3 + block) % 15);
        state.blend.eq_rgb = blend_eq_e'(block % 3);
        state.blend.eq_alpha = blend_eq_e'((block + 1) % 3);
      end else begin
        state.blend.src_rgb = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.dst_rgb = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.src_alpha = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.dst_alpha = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.eq_rgb = blend_eq_e'(k % 5);
        state.blend.eq_alpha = blend_eq_e'((k + k / 5) % 5);
        state.blend.write_mask = 4'(k % 16);
        if (k % 3 == 0) state.blend.enable = 1'b0;
      end
      state.blend.constant = rng_next(rng);
      state.blend.dither = (k % 2) == 1;
      if (k % 4 == 1) state.shader.program_id = ProgBary;
      if (fmt == FMT_RGBA16F) begin
        state.shader.program_id = ProgWide;
        state.shader.constant = random_fp16_pair(rng, special_percent);
      end
      pass.states.push_back(state);

      x0 = 2 * (k % 16);
      y0 = 2 * (k / 16);
      if (k % 4 == 3) begin
        add_triangle(pass, triangle(256 * x0, 256 * y0, 256 * (x0 + 2), 256 * y0, 256 * x0,
                                    256 * (y0 + 2), 1, k));
      end else begin
        add_rect(pass, x0, y0, x0 + 2, y0 + 2, 1, k);
      end
    end
    foreach (pass.tris[i]) begin
      pass.tris[i].prim_id = 24'(i + 1);
      if (fmt == FMT_RGBA16F) pass.tris[i].prim_id[15:0] = random_fp16(rng, special_percent);
    end
    if (fmt == FMT_RGBA16F) begin
      for (int i = 0; i < 32 * 32; i++) begin
        pass.color_preset[i] = {random_fp16(rng, special_percent),
                                random_fp16(rng, special_percent),
                                random_fp16(rng, special_percent),
                                random_fp16(rng, special_percent)};
      end
    end
    return pass;
  endfunction

  // BARY gradients under four states per format: dither off and on, blending off and on.
  function automatic scene_pass_t format_dither_pass(input int unsigned seed, input format_e fmt);
    /* verilator no_inline_task */
    scene_pass_t pass;
    pass = pass_default(32, 20);
    pass.color_fmt = fmt;
    pass.seed = seed;
    pass.color_load = LOAD_LOAD;
    for (int k = 0; k < 4; k++) begin
      rstate_t state;
      state = state_default(32'h0);
      state.shader.program_id = ProgBary;
      state.shader.constant = 32'h9C00_0000;
      state.blend.dither = k[0];
      if (k >= 2) begin
        state.blend.enable = 1'b1;
        state.blend.src_rgb = BF_SRC_ALPHA;
        state.blend.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
        state.blend.src_alpha = BF_ONE;
        state.blend.dst_alpha = BF_ONE_MINUS_SRC_ALPHA;
      end
      pass.states.push_back(state);
      add_triangle(pass, triangle(256 * (16 * (k & 1)) - 128, 256 * (10 * (k >> 1)) - 128,
                                  256 * (16 * (k & 1) + 16) + 128, 256 * (10 * (k >> 1)),
                                  256 * (16 * (k & 1) + 2) + 128, 256 * (10 * (k >> 1) + 10) + 128,
                                  1, k));
      add_rect(pass, 16 * (k & 1) + 1, 10 * (k >> 1) + 6, 16 * (k & 1) + 15, 10 * (k >> 1) + 10,
               1, k);
    end
    return pass;
  endfunction

  // SRGB8_A8 over every code. Row v is drawn with source R and G of v, ONE and CONSTANT_COLOR
  // (0x11 for R, 0x80 for G), over loaded pixels whose R codes are chosen so that, over all rows,
  // the linear R results take every 12-bit value. The G codes run through every code in every
  // row. The rows share one state, because the DEPTH program without a depth write takes its
  // R and G from the primitive ID, and a state per row would cost a state read per row.
  function automatic scene_pass_t format_srgb_pass(input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    rstate_t state;
    rng_t rng;
    int owner_v[4096];
    int owner_code[4096];
    int used[256];
    rng = rng_seed(seed, 32'h5267);
    pass = pass_default(32, 256);
    pass.color_fmt = FMT_SRGB8_A8;
    pass.seed = seed;
    pass.color_load = LOAD_LOAD;
    state = state_default(32'h0);
    state.shader.program_id = ProgDepth;
    state.blend.enable = 1'b1;
    state.blend.src_rgb = BF_ONE;
    state.blend.dst_rgb = BF_CONSTANT_COLOR;
    state.blend.constant = 32'hC0FF_8011;
    pass.states.push_back(state);

    // The last row that reaches each linear value, so that every row owns at most 32 values
    for (int l = 0; l < 4096; l++) owner_v[l] = -1;
    for (int v = 0; v < 256; v++) begin
      for (int code = 0; code < 256; code++) begin
        int linear;
        linear = blend_channel_unorm(state.blend, FMT_SRGB8_A8, 0,
                                     widen_rgba8({16'hFF80, 8'(v), 8'(v)}), 64'(code));
        owner_v[linear] = v;
        owner_code[linear] = code;
      end
    end
    for (int v = 0; v < 256; v++) used[v] = 0;
    for (int i = 0; i < 32 * 256; i++) pass.color_preset[i] = 64'(rng_next(rng));
    for (int l = 0; l < 4096; l++) begin
      int v;
      v = owner_v[l];
      if (v < 0 || used[v] >= 32) begin
        $fatal(1, "sRGB sweep: linear value %0d has no place", l);
      end
      pass.color_preset[32 * v + used[v]][7:0] = 8'(owner_code[l]);
      used[v]++;
    end
    for (int v = 0; v < 256; v++) begin
      for (int x = 0; x < 32; x++) pass.color_preset[32 * v + x][15:8] = 8'(32 * v + x);
      add_rect(pass, 0, v, 32, v + 1, 1, 0);
      pass.tris[pass.tris.size() - 2].prim_id = {8'h00, 8'(v), 8'(v)};
      pass.tris[pass.tris.size() - 1].prim_id = {8'h00, 8'(v), 8'(v)};
    end
    return pass;
  endfunction

  // An RGBA16F pass whose quads are partly covered: one-pixel rows that fill only the upper or
  // only the lower word of a quad, single columns, and small triangles, some blended.
  function automatic scene_pass_t format_half_word_pass(input int unsigned seed,
                                                        input int unsigned width,
                                                        input int unsigned height);
    /* verilator no_inline_task */
    scene_pass_t pass;
    rng_t rng;
    rstate_t state;
    rng = rng_seed(seed, 32'h4A1F);
    pass = pass_default(width, height);
    pass.color_fmt = FMT_RGBA16F;
    pass.seed = seed;
    pass.clear_color = random_fp16_pair(rng, 0);
    pass.clear_color_hi = random_fp16_pair(rng, 0);
    state = state_default(random_fp16_pair(rng, 0));
    state.shader.program_id = ProgWide;
    pass.states.push_back(state);
    state.shader.constant = random_fp16_pair(rng, 0);
    state.blend.enable = 1'b1;
    state.blend.dst_rgb = BF_ONE;
    state.blend.dst_alpha = BF_ONE;
    pass.states.push_back(state);
    state = state_depth(32'h0, CMP_LESS, 1'b1);
    state.shader.program_id = ProgDiscard;
    state.shader.constant = 32'h5A00_3C3C;
    state.shader.discards = 1'b1;
    pass.states.push_back(state);
    for (int y = 0; y < int'(height); y += 4) begin
      int offset;
      offset = int'(rng_range(rng, 0, 3));
      add_rect(pass, offset, y + ((y / 4) % 2), int'(width) - offset, y + ((y / 4) % 2) + 1,
               24'h40_0000, rng_range(rng, 0, 1));
    end
    for (int x = 1; x < int'(width); x += 6) begin
      add_rect(pass, x, 0, x + 1, int'(height), 24'h30_0000, rng_range(rng, 0, 2));
    end
    for (int n = 0; n < 20; n++) begin
      int cx;
      int cy;
      cx = 256 * int'(rng_range(rng, 0, width)) + int'(rng_range(rng, 0, 255));
      cy = 256 * int'(rng_range(rng, 0, height)) + int'(rng_range(rng, 0, 255));
      add_triangle(pass, triangle(cx, cy, cx + int'(rng_range(rng, 64, 700)),
                                  cy + int'(rng_range(rng, 0, 300)),
                                  cx + int'(rng_range(rng, 0, 300)),
                                  cy + int'(rng_range(rng, 64, 700)), 24'h20_0000,
                                  rng_range(rng, 0, 2)));
    end
    foreach (pass.tris[i]) pass.tris[i].prim_id = {8'h00, random_fp16(rng, 0)};
    return pass;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endpackage
