# Cheonan-RBE

Cheonan-RBE is the tile-based raster back end of an automotive cockpit GPU. It takes render
passes from per-context command rings, renders each 32x32 tile with 4x MSAA into an on-chip
tile buffer, and stores the resolved tile to memory through an AXI4 master. Shader cores sit
outside the block: it dispatches covered quads to them, takes their results back in any order
and blends them in submission order per sample. Its texture units serve the shader cores'
texture requests.

The block is written in SystemVerilog for one 384 MHz clock (2.6 ns) on ASAP7. The
specification at the ports, registers and between units is `doc/interface.rst`.

## Block diagram

```
 AXI4-Lite --> chr_regs --------------------------------------------+--> irq_o
                  |                                                  |
 doorbell ---> chr_cmd ---> chr_ctx_sched ---> chr_tile_fetch ---> chr_setup ---> chr_raster <--> chr_hiz
                  ^              |  slots            ^                               |
                  |              v                   |                               v  quads
                  |         chr_tile_buf <-----------|------- planes ------+    chr_order (scoreboard)
                  |          |   ^  clear/load/      |                     |     |        ^       |
                  |          |   |  resolve/store    |                     |     v        |       v
                  |          |   |                   |                   chr_zs (early) | chr_zs (late)
                  |          |   |                   |                     |            |       |
                  |          v   |                   |               chr_dispatch   returns   chr_rop
                  +------ chr_mem_port (AXI4 master, ID per context, window checks)
                                 ^                                         |            ^
                                 |                                         v            |
                        chr_tex_unit x N  <---- texture requests ----  shader cores (outside)
                  (chr_tex_addr, chr_tex_cache, chr_tex_filter) ---- texels ---->
```

## Builds

| build | quad lanes | texture units | contexts | AXI data | file list |
|---|---|---|---|---|---|
| large | 2 | 2 | 4 | 256 bits | `rtl/chr_large.f` |
| small | 1 | 1 | 2 | 128 bits | `rtl/chr_small.f` (defines `CHR_SMALL`) |

## Features

- Command rings with doorbells, render-pass decode and prefetch of the next pass.
- Two tile slots, each with its own preparation engine, overlapped with rasterization, smooth
  weighted round-robin of tile grants over the contexts, and a time bucket for a priority context. The next tile of a
  slot is granted and its stream read while the slot drains and stores, moves to the other
  slot if that one frees first, and tiles reach RASTER and the store in grant order. The next
  slot is fed to setup as soon as the previous one's last record has been sent, and tile fetch
  reads the stream 128 records ahead, so the large build keeps its lanes busy across tiles.
- Preemption by a priority doorbell: PREPARE tiles are dropped with a slot generation that
  discards their late load beats, the fed tile stops at the end of its 8x8 block and is saved
  with its resume point to the context's save area, restored before the context's other tiles
  once the save is answered, and protected until it has rasterized a block. A tile whose
  PRIM_END was already sent can be stopped too, and a context without a save area has its
  stopped tile discarded and granted again from its start. A tile that may not be stopped
  (protected, restarted, or of a context already stopping or holding a saved tile) is
  suspended in place instead: its feed is cut after its block, it keeps its slot and bank,
  and its stream resumes at the resume point once the priority tile has been fed. A priority
  tile takes the slot that frees first, and never waits as the next tile of a restarted tile.
  While a restarted tile holds a slot, no dropped, saved or restarted tile of any context is
  granted, so a victim's protected tiles never hold both slots against a priority tile. A
  preempted context's requests go without tokens until its save is written and are charged to
  its bucket, and so are its dropped load reads still queued at the port.
- Tile table prefetch, primitive streams with a state cache, triangle setup with edge, z and
  1/w planes, back-face and zero-area culling, scissor.
- 8x8 coarse rasterization with two quads per clock, one parallel-prefix adder shared by setup,
  the rasterizer and chr_zs, exact top-left coverage at the 4x sample
  pattern, and hierarchical Z with direction-aware pending-write counts.
- Early and late depth/stencil testing with every ES depth function and stencil operation.
- A 256-entry scoreboard with per-position lists and retirement in submission order per pixel.
- Render targets in RGBA8, sRGB8_A8, RGB565, RGBA4, RGB10A2, R8, RG8 and RGBA16F: every ES
  blend equation and factor, color masks, sRGB decode and encode through tables, ordered
  dither, FP16 blending in four stages, and clear, load, 4x resolve and store per format.
  RGBA16F tiles are rendered as two 32x16 halves with a clear flag per plane word.
- Texture units with a request port whose ready is per context, per-context descriptor entries,
  descriptor fills and request queues, descriptor and line reads offered only while the memory
  port has room for their context, a per-bank limit on each context's miss entries, a blocked
  lookup woken only by an event that can serve it, steps served oldest first across contexts
  with at most four passing a ready step, LOD through the log2 table, anisotropic filtering up
  to 16 probes (4 in the small build), wrap modes, a 32 KiB set-associative cache with
  per-context way masks and miss shares, and nearest, bilinear and trilinear filtering of
  RGBA8, sRGB8_A8, RGB565, RGBA4, RGB10A2, R8, RG8, RGBA16F and D24S8.
- AXI4 master with per-context IDs, window and permission checks, fault containment,
  per-context token-bucket regulators that can issue every clock, requests queued per client
  and context, requests of at most 4 KiB, read room per client and context, so that the command
  rings, tile fetch, the tile buffer's loads and the texture units offer a context's read only
  while the port can take it, write room per context at the tile buffer's write client, and
  a response buffer for the tile buffer's loads that covers 256 clocks of read latency, so that
  a restore reads at the bus rate.

What is not built yet is listed in `doc/known_issues.rst`.

## Running

```
make test        # unit and top-level tests (the CI test command)
make lint        # Verilator -Wall and slang on both builds
make elab        # synthesis lint: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs of retirement order and the texture miss tracker
make mutants     # the 34 planted faults (deliberate test bugs), each against its test or
                 # its equivalence proof, with the counts of the table
make coverage    # line and branch coverage of the small build in Verilator with the test plan's
                 # cover points, over the runs of dv/cov/runs.list (COV_REUSE=1 reuses a built
                 # model, COV_KEEP=1 the runs that passed); make coverage-all runs the whole
                 # test list
make coverage-points  # the same over the runs of the tests that the test plan names for its
                 # cover points, both builds
make coverage-unmeasured  # the lines, branches and cover points that only the large build
                 # elaborates, which make coverage does not measure
make synth       # synthesis of both builds and a worst-slack table per unit (outside CI)
make synth-unit UNIT=chr_rop  # one unit alone under syn/chr_unit.sdc, BUILD=small for the small build
make pnr         # each unit of the top placed and routed at both corners, and its routed
                 # netlist proved equal to the RTL (outside CI); make pnr-unit UNIT=chr_cmd for one.
                 # Every unit passes every check on the RTL of commit 0dcd904, chr_tex_unit as its
                 # three parts (doc/results.rst, doc/known_issues.rst). The layout needs no ECO
                 # or metal change beyond the copy of the RAM abstract that syn/pnr_ram_lef.py
                 # writes
make gate        # the reset check from unknown values and a textured, blended render test on a
                 # synthesized netlist (outside CI); GATE_BUILD=small for the small build's,
                 # GATE_UNITS="chr_rop chr_zs" puts unit netlists inside the RTL of the rest
make model       # Murphi model of the ordering protocol (outside CI, needs rumur)
make tables      # regenerates the lookup tables
```

`.ci/run` runs lint, elab, the proofs, coverage, the whole mutant table, and the tests. `make test`
starts the runs listed in `dv/tests/tests.weights` first, heaviest first. The runs named in
`dv/tests/tests.two_state` start the block in two states from a random state drawn from the
seed (`tools/README.rst`), and the others start from unknown values. The isolation run
splits its loss into causes with `+iso_split` (`dv/tests/chr_iso_split_mon.sv`), and the
shared client tests (`dv/tests/test_shared_iso.sv`) check each context's waits at the texture
and memory-port clients beside a regulated one. The layout settings are `syn/config.mk` and
`syn/chr_unit.sdc`. The tools, their commands and their versions are in `tools/`
(`tools/README.rst`).

## Measured results

Results are in `doc/results.rst`, each with the make target that measured it.
