// Exact sample coverage and z range of one 8x8 block per clock, in three stages.
module chr_raster_cover
  import chr_pkg::*;
  import chr_raster_pkg::*;
  import chr_prefix_pkg::*;
(
    input  logic       clk_i,
    input  logic       b1_load_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walk control fields travel in the item
    input  walk_tri_t  walk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  walk_item_t item_i,
    input  block_step_t step_i,
    input  logic       b2_load_i,
    input  logic       b3_load_i,
    output block_cov_t block_o
);

  localparam int unsigned BlockSize = TileSize / BlocksPerSide;
  localparam int unsigned TestWidth = EdgeWidth - 8;  // sample tests above the fraction bits
  localparam logic signed [WalkWidth-1:0] EdgeMax = WalkWidth'((64'd1 << (EdgeWidth - 2)) - 1);
  localparam logic signed [WalkWidth-1:0] EdgeMin = -WalkWidth'(64'd1 << (EdgeWidth - 2));
  localparam logic signed [ZSumWidth-17:0] DepthMax = (ZSumWidth - 16)'(24'hFF_FFFF);
  // Rounding to the nearest unit, then one unit of margin on each side
  localparam logic signed [ZSumWidth-1:0] RoundDown = -ZSumWidth'(1 << 15);
  localparam logic signed [ZSumWidth-1:0] RoundUp = ZSumWidth'(3 << 15);

  // Minus the edge value at a sample of pixel (0, 0), without its fraction,
  // leaves stage 1 with only its low half summed and its high half as two
  // rows. The sample rows leave stage 2 the same way, and each high half is
  // summed in stage 3 from the sample's rows and the row step's high half,
  // which are shared along y and across samples.
  localparam int unsigned HalfWidth = TestWidth / 2;
  localparam int unsigned LowBits = 8 + HalfWidth;  // fraction and low half

  typedef struct packed {
    logic [HalfWidth-1:0]      low;
    logic                      carry;  // into the high half
    logic [1:0][HalfWidth-1:0] high;
  } sample_t;

  typedef struct packed {
    walk_item_t                       item;
    sample_t [2:0][3:0]               sample;
    coef_mul_t [2:0]                  a;
    coef_mul_t [2:0]                  b;
    logic [ZSumWidth-17:0]            zlo;         // rounded, whole units
    logic [ZSumWidth-17:0]            zhi;
    logic [BlockSize-1:0]             cols;
    logic [BlockSize-1:0]             rows;
  } b1_t;

  typedef struct packed {
    walk_item_t                                    item;
    logic [2:0][BlockSize-1:0][3:0][HalfWidth-1:0] row_low;    // [edge][y][sample]
    logic [2:0][BlockSize-1:0][3:0]                row_carry;  // into the high half
    logic [2:0][3:0][1:0][HalfWidth-1:0]           sample_high;
    logic [2:0][3:0]                               sample_carry;
    logic [2:0][BlockSize-1:0][HalfWidth-1:0]      step_high;  // of minus b*y, less one
    coef_mul_t [2:0]                               a;
    depth_t                                        zmin;
    depth_t                                        zmax;
    logic [BlockSize-1:0][BlockSize-1:0]           pixels;     // [y][x] inside the clip rectangle
  } b2_t;

  function automatic coef_t times_small(input coef_mul_t m, input logic [2:0] k);
    case (k)
      3'd0: return '0;
      3'd1: return m.m1;
      3'd2: return m.m1 << 1;
      3'd3: return m.m3;
      3'd4: return m.m1 << 2;
      3'd5: return m.m5;
      3'd6: return m.m3 << 1;
      default: return m.m7;
    endcase
  endfunction

  function automatic depth_t depth_clamp(input logic signed [ZSumWidth-17:0] t);
    if (t < 0) begin
      return '0;
    end else if (t > DepthMax) begin
      return '1;
    end
    return depth_t'(t);
  endfunction

  // Saturation of the edge value at the block origin. Offsets inside a block
  // stay below 2^38, so saturating keeps every sign. The three terms are
  // reduced to two rows, and the upper two sections of their sum are formed
  // for both carries with the saturation judged on each, because the adders
  // come out as ripple chains.
  localparam int unsigned OriginLow = 15;
  localparam int unsigned OriginMid = 15;
  localparam int unsigned OriginHigh = WalkWidth - OriginLow - OriginMid;
  localparam int unsigned SatBit = EdgeWidth - 2;  // first bit that saturates

  typedef struct packed {
    logic over;
    logic under;
  } limit_t;

  function automatic limit_t edge_limit(input logic [WalkWidth-1:0] sum,
                                        input logic [WalkWidth-1:0] carry);
    logic [OriginLow:0] low;
    /* verilator lint_off UNUSEDSIGNAL */  // only the carries and the upper section are judged
    logic [OriginMid:0] mid_zero;
    logic [OriginMid+1:0] mid_one;
    /* verilator lint_on UNUSEDSIGNAL */
    logic mid_carry;
    logic [OriginHigh-1:0] high_zero;
    logic [OriginHigh:0] high_one;
    logic over_zero;
    logic over_one;
    logic under_zero;
    logic under_one;
    limit_t limit;
    low = {1'b0, sum[OriginLow-1:0]} + {1'b0, carry[OriginLow-1:0]};
    mid_zero = {1'b0, sum[OriginLow+:OriginMid]} + {1'b0, carry[OriginLow+:OriginMid]};
    mid_one = {1'b0, sum[OriginLow+:OriginMid], 1'b1} + {1'b0, carry[OriginLow+:OriginMid], 1'b1};
    high_zero = sum[WalkWidth-1-:OriginHigh] + carry[WalkWidth-1-:OriginHigh];
    high_one = {sum[WalkWidth-1-:OriginHigh], 1'b1} + {carry[WalkWidth-1-:OriginHigh], 1'b1};
    over_zero = !high_zero[OriginHigh-1] && (high_zero[OriginHigh-2:SatBit-OriginLow-OriginMid] != '0);
    over_one = !high_one[OriginHigh] && (high_one[OriginHigh-1:SatBit-OriginLow-OriginMid+1] != '0);
    under_zero = high_zero[OriginHigh-1] && (high_zero[OriginHigh-2:SatBit-OriginLow-OriginMid] != '1);
    under_one = high_one[OriginHigh] && (high_one[OriginHigh-1:SatBit-OriginLow-OriginMid+1] != '1);
    mid_carry = low[OriginLow] ? mid_one[OriginMid+1] : mid_zero[OriginMid];
    limit.over = mid_carry ? over_one : over_zero;
    limit.under = mid_carry ? under_one : under_zero;
    return limit;
  endfunction

  // Minus the edge value at one sample. The sample offset and the negation
  // join the origin sum as further rows, because -(e + o) equals
  // ~(e + o - 1), which is ~s + ~c + 1 for the two rows s and c of e + o - 1.
  // A saturated value -(limit + o) is -limit + ~o + 1 in the same form. The
  // low sums of all three are formed before the limit selects one.
  function automatic sample_t negated_sample(input edge_val_t sum, input edge_val_t carry,
                                             input logic [OffsetWidth-1:0] offset,
                                             input limit_t limit);
    edge_val_t extended;
    edge_val_t sum_offset;
    edge_val_t carry_offset;
    edge_val_t [1:0] rows;
    edge_val_t [1:0] over_rows;
    edge_val_t [1:0] under_rows;
    logic [LowBits:0] low;
    logic [LowBits:0] over_low;
    logic [LowBits:0] under_low;
    sample_t result;
    extended = EdgeWidth'($signed(offset));
    sum_offset = sum ^ carry ^ extended;
    carry_offset = ((sum & carry) | (sum & extended) | (carry & extended)) << 1;
    rows[0] = sum_offset ^ carry_offset;
    rows[1] = ~((sum_offset | carry_offset) << 1);
    over_rows[0] = -EdgeWidth'(EdgeMax);
    over_rows[1] = ~extended;
    under_rows[0] = -EdgeWidth'(EdgeMin);
    under_rows[1] = ~extended;
    low = (LowBits + 1)'(prefix_add(prefix_t'(rows[0][LowBits-1:0]),
                                    prefix_t'(rows[1][LowBits-1:0]), 1'b1));
    over_low = (LowBits + 1)'(prefix_add(prefix_t'(over_rows[0][LowBits-1:0]),
                                         prefix_t'(over_rows[1][LowBits-1:0]), 1'b1));
    under_low = (LowBits + 1)'(prefix_add(prefix_t'(under_rows[0][LowBits-1:0]),
                                          prefix_t'(under_rows[1][LowBits-1:0]), 1'b1));
    if (limit.over) begin
      rows = over_rows;
      low = over_low;
    end else if (limit.under) begin
      rows = under_rows;
      low = under_low;
    end
    result.low = low[LowBits-1:8];
    result.carry = low[LowBits];
    result.high[0] = rows[0][EdgeWidth-1:LowBits];
    result.high[1] = rows[1][EdgeWidth-1:LowBits];
    return result;
  endfunction

  function automatic zsum_t z_origin(input zsum_t corner, input zsum_t x_step,
                                     input zsum_t y_step, input zsum_t round);
    zsum_t sum;
    zsum_t carry;
    zsum_t sum_round;
    zsum_t carry_round;
    sum = corner ^ x_step ^ y_step;
    carry = ((corner & x_step) | (corner & y_step) | (x_step & y_step)) << 1;
    sum_round = sum ^ carry ^ round;
    carry_round = ((sum & carry) | (sum & round) | (carry & round)) << 1;
    return ZSumWidth'(prefix_add(prefix_t'(sum_round), prefix_t'(carry_round), 1'b0));
  endfunction

  b1_t b1_d;
  b1_t b1_q;
  b2_t b2_d;
  b2_t b2_q;
  block_cov_t b3_d;
  block_cov_t b3_q;

  // STAGE 1: SAMPLE EDGE VALUES AT THE BLOCK ORIGIN, Z RANGE
  always_comb begin
    zsum_t zx_step;
    zsum_t zy_step;
    /* verilator lint_off UNUSEDSIGNAL */  // the fraction only carries into the whole units
    zsum_t zlo;
    zsum_t zhi;
    /* verilator lint_on UNUSEDSIGNAL */

    b1_d.item = item_i;
    for (int e = 0; e < 3; e++) begin
      logic [WalkWidth-1:0] x_step;
      logic [WalkWidth-1:0] y_step;
      logic [WalkWidth-1:0] sum;
      logic [WalkWidth-1:0] carry;
      limit_t limit;
      x_step = WalkWidth'($signed(step_i.x[e])) << 11;
      y_step = WalkWidth'($signed(step_i.y[e])) << 11;
      sum = walk_i.edges[e].c ^ x_step ^ y_step;
      carry = ((walk_i.edges[e].c & x_step) | (walk_i.edges[e].c & y_step) | (x_step & y_step)) << 1;
      limit = edge_limit(sum, carry);
      for (int s = 0; s < 4; s++) begin
        b1_d.sample[e][s] = negated_sample(EdgeWidth'(sum), EdgeWidth'(carry),
                                           walk_i.edges[e].offset[s], limit);
      end
      b1_d.a[e] = walk_i.edges[e].a;
      b1_d.b[e] = walk_i.edges[e].b;
    end

    zx_step = ZSumWidth'($signed(step_i.zx)) << 7;
    zy_step = ZSumWidth'($signed(step_i.zy)) << 7;
    zlo = z_origin(walk_i.zlo, zx_step, zy_step, RoundDown);
    zhi = z_origin(walk_i.zhi, zx_step, zy_step, RoundUp);
    b1_d.zlo = zlo[ZSumWidth-1:16];
    b1_d.zhi = zhi[ZSumWidth-1:16];
    b1_d.cols = walk_i.cols[item_i.bx*BlockSize+:BlockSize];
    b1_d.rows = walk_i.rows[item_i.by*BlockSize+:BlockSize];
  end

  always_ff @(posedge clk_i) begin
    if (b1_load_i) begin
      b1_q <= b1_d;
    end
  end

  // STAGE 2: SAMPLE ROWS AND DEPTH CLAMP
  // A sample is inside an edge when a*x + b*y + c, with the top-left bias already
  // in c, is positive. Each sample row holds its negated remainder, which the
  // column term must exceed. The column and row steps are whole pixels, so the
  // lowest eight bits never decide a test and are left out.
  always_comb begin
    b2_d.item = b1_q.item;
    for (int e = 0; e < 3; e++) begin
      for (int y = 0; y < BlockSize; y++) begin
        logic [TestWidth-1:0] step;
        step = ~TestWidth'($signed(times_small(b1_q.b[e], 3'(y))));
        b2_d.step_high[e][y] = step[TestWidth-1:HalfWidth];
        for (int s = 0; s < 4; s++) begin
          logic [HalfWidth:0] low;
          low = (HalfWidth + 1)'(prefix_add(prefix_t'(b1_q.sample[e][s].low),
                                            prefix_t'(step[HalfWidth-1:0]), 1'b1));
          b2_d.row_low[e][y][s] = low[HalfWidth-1:0];
          b2_d.row_carry[e][y][s] = low[HalfWidth];
        end
      end
      for (int s = 0; s < 4; s++) begin
        b2_d.sample_high[e][s] = b1_q.sample[e][s].high;
        b2_d.sample_carry[e][s] = b1_q.sample[e][s].carry;
      end
    end
    b2_d.a = b1_q.a;
    b2_d.zmin = depth_clamp(b1_q.zlo);
    b2_d.zmax = depth_clamp(b1_q.zhi);
    for (int y = 0; y < BlockSize; y++) begin
      for (int x = 0; x < BlockSize; x++) begin
        b2_d.pixels[y][x] = b1_q.rows[y] && b1_q.cols[x];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b2_load_i) begin
      b2_q <= b2_d;
    end
  end

  // STAGE 3: ROW HIGH HALVES AND SAMPLE TESTS
  logic [2:0][BlockSize-1:0][TestWidth-1:0] column;  // [edge][x]
  logic [2:0][BlockSize-1:0][3:0][TestWidth-1:0] row;  // [edge][y][sample], minus b*y
  logic [2:0][BlockSize-1:0][3:0][BlockSize-1:0] hit;  // [edge][y][sample][x]

  for (genvar e = 0; e < 3; e++) begin : g_edge
    for (genvar x = 0; x < BlockSize; x++) begin : g_column
      assign column[e][x] = TestWidth'($signed(times_small(b2_q.a[e], 3'(x))));
    end
    for (genvar y = 0; y < BlockSize; y++) begin : g_row
      for (genvar s = 0; s < 4; s++) begin : g_sample
        logic [HalfWidth-1:0] high_sum;
        logic [HalfWidth-1:0] high_carry;

        // The sample's carry takes the free low bit of the carry row
        assign high_sum = b2_q.sample_high[e][s][0] ^ b2_q.sample_high[e][s][1] ^
            b2_q.step_high[e][y];
        assign high_carry = {
          HalfWidth'(((b2_q.sample_high[e][s][0] & b2_q.sample_high[e][s][1]) |
                      (b2_q.sample_high[e][s][0] & b2_q.step_high[e][y]) |
                      (b2_q.sample_high[e][s][1] & b2_q.step_high[e][y])) << 1) |
          HalfWidth'(b2_q.sample_carry[e][s])
        };
        assign row[e][y][s] = {
          HalfWidth'(prefix_add(prefix_t'(high_sum), prefix_t'(high_carry),
                                b2_q.row_carry[e][y][s])),
          b2_q.row_low[e][y][s]
        };
        for (genvar x = 0; x < BlockSize; x++) begin : g_test
          assign hit[e][y][s][x] = $signed(column[e][x]) > $signed(row[e][y][s]);
        end
      end
    end
  end

  assign b3_d.item = b2_q.item;
  assign b3_d.zmin = b2_q.zmin;
  assign b3_d.zmax = b2_q.zmax;

  for (genvar q = 0; q < QuadsPerBlock; q++) begin : g_quad
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      localparam int unsigned X = 2 * (q % 4) + (p % 2);
      localparam int unsigned Y = 2 * (q / 4) + (p / 2);
      for (genvar s = 0; s < 4; s++) begin : g_sample
        assign b3_d.coverage[q][4*p+s] = (b2_q.item.kind == ITEM_BLOCK) && b2_q.pixels[Y][X] &&
            hit[0][Y][s][X] && hit[1][Y][s][X] && hit[2][Y][s][X];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b3_load_i) begin
      b3_q <= b3_d;
    end
  end

  assign block_o = b3_q;

endmodule
