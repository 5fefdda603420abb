// Z plane evaluated at the sixteen sample positions of a quad, two clocks deep.
module chr_zs_eval
  import chr_pkg::*;
  import chr_prefix_pkg::*;
(
    input  logic          clk_i,
    input  plane_t        plane_i,
    input  logic   [ 3:0] qx_i,
    input  logic   [ 3:0] qy_i,
    output depth_t [15:0] depth_o
);

  localparam int unsigned SumWidth = 52;

  typedef logic signed [SumWidth-1:0] sum_t;

  // Sample offsets in 1/16 pixel from the quad corner, by pixel column or row and sample
  localparam int unsigned OffsetX[8] = '{6, 14, 2, 10, 22, 30, 18, 26};
  localparam int unsigned OffsetY[8] = '{2, 6, 10, 14, 18, 22, 26, 30};

  localparam depth_t DepthMax = '1;

  function automatic sum_t add_fast(input sum_t a, input sum_t b, input logic carry_in);
    return sum_t'(prefix_add(prefix_t'(a), prefix_t'(b), carry_in));
  endfunction

  // Sample sums are split in three sections and the upper two are formed for
  // both carries, so the clamp can judge both upper candidates early.
  localparam int unsigned SumLow = 17;
  localparam int unsigned SumMid = 17;
  localparam int unsigned SumHigh = SumWidth - SumLow - SumMid;

  typedef struct packed {
    logic [SumHigh-1:0] high_zero;  // upper section without and with a carry in
    logic [SumHigh-1:0] high_one;
    logic [SumMid:0]    mid_zero;   // middle section with its carry out
    logic [SumMid:0]    mid_one;
    logic               carry;      // out of the low section
    logic [SumLow-1:0]  low;
  } split_t;

  function automatic split_t add_split(input sum_t a, input sum_t b);
    split_t result;
    logic [SumLow:0] low;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only feeds the carry in
    logic [SumMid+1:0] mid_one;
    logic [SumHigh:0] high_one;
    /* verilator lint_on UNUSEDSIGNAL */
    low = {1'b0, a[SumLow-1:0]} + {1'b0, b[SumLow-1:0]};
    result.carry = low[SumLow];
    result.low = low[SumLow-1:0];
    result.mid_zero = {1'b0, a[SumLow+:SumMid]} + {1'b0, b[SumLow+:SumMid]};
    mid_one = {1'b0, a[SumLow+:SumMid], 1'b1} + {1'b0, b[SumLow+:SumMid], 1'b1};
    result.mid_one = mid_one[SumMid+1:1];
    result.high_zero = a[SumWidth-1-:SumHigh] + b[SumWidth-1-:SumHigh];
    high_one = {a[SumWidth-1-:SumHigh], 1'b1} + {b[SumWidth-1-:SumHigh], 1'b1};
    result.high_one = high_one[SumHigh:1];
    return result;
  endfunction

  // Three rows to two
  function automatic sum_t [1:0] compress(input sum_t a, input sum_t b, input sum_t c);
    prefix_t [1:0] pair;
    pair = carry_save(prefix_t'(a), prefix_t'(b), prefix_t'(c));
    return {sum_t'(pair[1]), sum_t'(pair[0])};
  endfunction

  // Corner term x qx + y qy in carry-save form, eight rows to two
  function automatic sum_t [1:0] corner_rows(input sum_t x, input sum_t y, input logic [3:0] qx,
                                             input logic [3:0] qy);
    sum_t [7:0] rows;
    sum_t [1:0] first;
    sum_t [1:0] second;
    sum_t [1:0] third;
    sum_t [1:0] fourth;
    sum_t [1:0] fifth;
    sum_t [1:0] last;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      rows[bit_index]   = qx[bit_index] ? (x <<< bit_index) : '0;
      rows[4+bit_index] = qy[bit_index] ? (y <<< bit_index) : '0;
    end
    first  = compress(rows[0], rows[1], rows[2]);
    second = compress(rows[3], rows[4], rows[5]);
    third  = compress(first[0], first[1], second[0]);
    fourth = compress(second[1], rows[6], rows[7]);
    fifth  = compress(third[0], third[1], fourth[0]);
    last   = compress(fifth[0], fifth[1], fourth[1]);
    return last;
  endfunction

  // Depth of a sample sum in 1/65536 units, clamped
  localparam int unsigned DepthLow = 16;
  localparam int unsigned DepthHigh = DepthLow + $bits(depth_t);

  localparam int unsigned OverLow = DepthHigh - SumLow - SumMid;  // first bit above a depth

  function automatic depth_t clamp_depth(input split_t value);
    logic [SumMid:0] mid;
    logic [OverLow-1:0] high;
    logic negative;
    logic over;
    mid = value.carry ? value.mid_one : value.mid_zero;
    if (mid[SumMid]) begin
      negative = value.high_one[SumHigh-1];
      over = |value.high_one[SumHigh-1:OverLow];
      high = value.high_one[OverLow-1:0];
    end else begin
      negative = value.high_zero[SumHigh-1];
      over = |value.high_zero[SumHigh-1:OverLow];
      high = value.high_zero[OverLow-1:0];
    end
    if (negative) begin
      return '0;
    end else if (over) begin
      return DepthMax;
    end
    return {high, mid[SumMid-1:0], value.low[SumLow-1:DepthLow]};
  endfunction

  // Gradient times an odd factor from 1 to 15, from a single add
  function automatic sum_t odd_multiple(input sum_t one, input int unsigned factor);
    sum_t [1:0] pair;
    case (factor)
      1: return one;
      3: return add_fast(one <<< 1, one, 1'b0);
      5: return add_fast(one <<< 2, one, 1'b0);
      7: return add_fast(one <<< 3, ~one, 1'b1);
      9: return add_fast(one <<< 3, one, 1'b0);
      11: begin
        pair = compress(one <<< 3, one <<< 1, one);
        return add_fast(pair[0], pair[1], 1'b0);
      end
      13: begin
        // 16 - 2 - 1, with the two missing units in the empty carry bit and the carry in
        pair = compress(one <<< 4, ~(one <<< 1), ~one);
        return add_fast(pair[0], pair[1] | sum_t'(1), 1'b1);
      end
      default: return add_fast(one <<< 4, ~one, 1'b1);
    endcase
  endfunction

  // CORNER PRODUCTS AND GRADIENT MULTIPLES
  // Every odd multiple of the gradients is formed here, so the offsets of the
  // next clock are only selected. The corner term stays in carry-save form
  // until the base sum, so this stage holds no adder behind the rows.
  sum_t [1:0] corner_q;
  sum_t       c_q;
  sum_t [7:0] multiple_x_q;  // gradient times 1, 3, 5 up to 15
  sum_t [7:0] multiple_y_q;

  always_ff @(posedge clk_i) begin
    corner_q <= corner_rows(sum_t'($signed(plane_i.x)), sum_t'($signed(plane_i.y)), qx_i, qy_i);
    c_q      <= sum_t'($signed(plane_i.c));
    for (int unsigned index = 0; index < 8; index++) begin
      multiple_x_q[index] <= odd_multiple(sum_t'($signed(plane_i.x)), 2 * index + 1);
      multiple_y_q[index] <= odd_multiple(sum_t'($signed(plane_i.y)), 2 * index + 1);
    end
  end

  // BASE AND OFFSET TERMS
  // A quad step is 32 sample units, and the added half unit rounds.
  sum_t       base_d;
  sum_t       base_q;
  sum_t [7:0] offset_x_d;
  sum_t [7:0] offset_x_q;
  sum_t [7:0] offset_y_d;
  sum_t [7:0] offset_y_q;

  sum_t [1:0] corner_pair;
  sum_t [1:0] base_pair;

  assign corner_pair = compress(c_q, corner_q[0] <<< 5, corner_q[1] <<< 5);
  assign base_pair = compress(corner_pair[0], corner_pair[1], sum_t'(32768));
  assign base_d = add_fast(base_pair[0], base_pair[1], 1'b0);

  // Every offset is even, so the odd half is scaled and then doubled.
  for (genvar index = 0; index < 8; index++) begin : g_offsets
    assign offset_x_d[index] = multiple_x_q[OffsetX[index] / 4] <<< 1;
    assign offset_y_d[index] = multiple_y_q[OffsetY[index] / 4] <<< 1;
  end

  always_ff @(posedge clk_i) begin
    base_q     <= base_d;
    offset_x_q <= offset_x_d;
    offset_y_q <= offset_y_d;
  end

  // SAMPLES
  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_sample
    localparam int unsigned Pixel = sample / 4;
    localparam int unsigned Column = (Pixel % 2) * 4 + sample % 4;
    localparam int unsigned Row = (Pixel / 2) * 4 + sample % 4;
    sum_t   [1:0] pair;
    split_t       total;

    assign pair = compress(base_q, offset_x_q[Column], offset_y_q[Row]);
    assign total = add_split(pair[0], pair[1]);
    assign depth_o[sample] = clamp_depth(total);
  end

endmodule
