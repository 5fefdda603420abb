// FILL RATE
// The fill scene: a 256x256 target covered three times by meshes of 64-pixel triangles, drawn
// back to front with depth LESS and a bilinear 64x64 texture at one texel per pixel.

localparam int unsigned FillSize = 256;
localparam real FillTargetLarge = 7.2;
localparam real FillTargetSmall = 3.6;

bit              fill_measure;
longint unsigned fill_returns;
longint unsigned fill_covered;
longint unsigned fill_mark_cycle [int unsigned];
longint unsigned fill_mark_returns [int unsigned];
longint unsigned fill_mark_covered [int unsigned];

// Tile boundaries are taken from the color store: a tile's first write burst marks the end of
// its rendering, which the port shows without looking inside the block.
always @(posedge clk) begin
  if (rst_n && fill_measure) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (ret_valid[lane] && ret_ready[lane]) fill_returns++;
      if (disp_valid[lane] && disp_ready[lane]) begin
        for (int p = 0; p < 4; p++) begin
          if (disp[lane].coverage[4*p+:4] != 4'h0) fill_covered++;
        end
      end
    end
    if (m_axi_awvalid && m_axi_awready && render_current_targets.size() != 0) begin
      longint offset;
      int unsigned tile;
      offset = longint'(m_axi_awaddr) - longint'(render_current_targets[0].color_base);
      if (offset >= 0 &&
          offset < longint'(render_current_targets[0].color_pitch) * FillSize) begin
        tile = int'(offset / longint'(render_current_targets[0].color_pitch)) / 32 *
               render_current_targets[0].tiles_x +
               int'(offset % longint'(render_current_targets[0].color_pitch)) / 128;
        if (!fill_mark_cycle.exists(tile)) begin
          fill_mark_cycle[tile] = cycle;
          fill_mark_returns[tile] = fill_returns;
          fill_mark_covered[tile] = fill_covered;
        end
      end
    end
  end
end

function automatic void fill_scene(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(1, 32'hF111);
  pass = chr_scene_pkg::pass_default(FillSize, FillSize);
  pass.depth_store = 1'b0;
  texture = chr_scene_pkg::texture_default(64, 64);
  pass.textures.push_back(texture);
  state = texture_state(texture_constant(0, 6, 6, 0, 1'b0, 1'b0, 1'b0));
  state.z_test = 1'b1;
  state.z_write = 1'b1;
  state.z_func = CMP_LESS;
  pass.states.push_back(state);

  // 16x8 cells split on a diagonal, one mesh per layer, farthest first
  for (int layer = 0; layer < 3; layer++) begin
    int x0;
    int y0;
    x0 = -16 + 5 * layer;
    y0 = -8 + 3 * layer;
    for (int j = 0; j < 34; j++) begin
      for (int i = 0; i < 18; i++) begin
        int ax;
        int ay;
        int unsigned z;
        ax = 256 * (x0 + 16 * i);
        ay = 256 * (y0 + 8 * j);
        z = 24'hC0_0000 - 24'h40_0000 * layer;
        chr_scene_pkg::add_triangle(pass, render_tri(ax, ay, ax + 4096, ay, ax + 4096, ay + 2048,
                                                     z, 0));
        chr_scene_pkg::add_triangle(pass, render_tri(ax, ay, ax + 4096, ay + 2048, ax, ay + 2048,
                                                     z, 0));
      end
    end
  end
  render_add_pass(setup, pass);
endfunction

function automatic void fill_start();
  fill_returns = 0;
  fill_covered = 0;
  fill_mark_cycle.delete();
  fill_mark_returns.delete();
  fill_mark_covered.delete();
endfunction

// Pixels per clock between the end of the first tile and the end of the second-to-last.
task automatic fill_report(inout bit passed);
  int unsigned tiles;
  int unsigned first;
  int unsigned last;
  real clocks;
  real rate;
  real covered_rate;
  real target;
  tiles = (FillSize / 32) * (FillSize / 32);
  first = 0;
  last = tiles - 2;
  target = (NumLanes == 2) ? FillTargetLarge : FillTargetSmall;
  if (!fill_mark_cycle.exists(first) || !fill_mark_cycle.exists(last) ||
      fill_mark_cycle[last] <= fill_mark_cycle[first]) begin
    fail("the fill scene stored no tiles to measure between");
  end else begin
    clocks = real'(fill_mark_cycle[last] - fill_mark_cycle[first]);
    rate = 4.0 * real'(fill_mark_returns[last] - fill_mark_returns[first]) / clocks;
    covered_rate = real'(fill_mark_covered[last] - fill_mark_covered[first]) / clocks;
    $display("fill rate: %0.2f pixels per clock (%0.2f covered), target %0.1f, %0.0f clocks",
             rate, covered_rate, target, clocks);
    if (rate < target) fail($sformatf("fill rate %0.2f is below %0.1f", rate, target));
  end
  passed = (test_failures == 0);
endtask
