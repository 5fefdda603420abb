// Directed tests for planted faults that the other tests let through.

// BAD SOURCE FACTOR
// A STATE record whose color source factor is 15 must fault the pass, like any other
// factor of 15.
task automatic test_mutants_bad_src_factor(output bit passed);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  setup = render_setup_new();
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  state = chr_scene_pkg::state_default(32'hFFFF_0000);
  state.blend.src_rgb = blend_factor_e'(4'hF);
  pass.states.push_back(state);
  chr_scene_pkg::add_rect(pass, 2, 2, 20, 20, 1, 0);
  chr_scene_pkg::add_rect(pass, 40, 40, 60, 60, 1, 1);
  render_add_pass(setup, pass);
  setup.expect_fault = 1'b1;
  render_execute(setup, passed);
endtask

// SLOPED DEPTH
// Triangles whose vertices all have different depths, with a nonzero depth at vertex 0,
// drawn under a LESS test with depth writes, so a wrong z plane shows in both images.
task automatic test_mutants_depth_slope(output bit passed);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_tri_t shape;
  setup = render_setup_new();
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_4060, CMP_LESS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF60_4020, CMP_LESS, 1'b1));

  shape = render_tri(256 * 2, 256 * 2, 256 * 60, 256 * 6, 256 * 10, 256 * 58, 0, 0);
  shape.v[0].z = 24'h20_0000;
  shape.v[1].z = 24'hC0_0000;
  shape.v[2].z = 24'h70_0000;
  chr_scene_pkg::add_triangle(pass, shape);

  // A flat triangle across the slope, in front of part of it only
  shape = render_tri(256 * 4, 256 * 40, 256 * 62, 256 * 30, 256 * 50, 256 * 62, 24'h60_0000, 1);
  chr_scene_pkg::add_triangle(pass, shape);

  shape = render_tri(256 * 62, 256 * 62, 256 * 3, 256 * 50, 256 * 40, 256 * 3, 0, 1);
  shape.v[0].z = 24'h10_0000;
  shape.v[1].z = 24'hE0_0000;
  shape.v[2].z = 24'h50_0000;
  chr_scene_pkg::add_triangle(pass, shape);
  render_add_pass(setup, pass);
  render_execute(setup, passed);
endtask
