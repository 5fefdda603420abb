// Plane slopes and constants of triangle setup, from the numerators and recip(|A|).
module chr_setup_plane
  import chr_pkg::*;
  import chr_prefix_pkg::*;
#(
    parameter int unsigned NumPlanes = 4,
    parameter int unsigned NumWidth = 51,  // signed plane numerators
    parameter int unsigned ExpWidth = 6,
    localparam int unsigned NumSlopes = 2 * NumPlanes,
    localparam int unsigned Latency = 9
) (
    input  logic                                      clk_i,
    input  logic                                      en_i,
    input  logic signed [NumSlopes-1:0][NumWidth-1:0] num_i,   // x then y, per plane
    input  logic        [         23:0]               mant_i,
    input  logic        [ ExpWidth-1:0]               n_i,
    input  logic                                      neg_i,   // A < 0
    input  logic signed [         24:0]               x0_i,    // vertex 0, tile-relative
    input  logic signed [         24:0]               y0_i,
    input  logic        [NumPlanes-1:0][        23:0] a0_i,    // vertex 0 value
    output plane_t      [NumPlanes-1:0]               plane_o
);

  localparam int unsigned ProdWidth = NumWidth + 25;
  localparam int unsigned CProdWidth = 40 + 25;
  localparam int unsigned ConstWidth = CProdWidth + 3;
  localparam int unsigned SlopeStage = 5;  // slopes enter the constant

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [39:0] slope_t;

  // Inputs other than the products ride alongside the multipliers
  typedef struct packed {
    logic [ExpWidth-1:0]        n;
    logic                       neg;
    logic signed [24:0]         x0;
    logic signed [24:0]         y0;
    logic [NumPlanes-1:0][23:0] a0;
  } side_t;

  side_t side_q[1:SlopeStage];

  for (genvar k = 1; k <= SlopeStage; k++) begin : g_side
    if (k == 1) begin : g_first
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          side_q[k] <= '{n: n_i, neg: neg_i, x0: x0_i, y0: y0_i, a0: a0_i};
        end
      end
    end else begin : g_next
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          side_q[k] <= side_q[k-1];
        end
      end
    end
  end

  // SATURATION
  function automatic slope_t sat40(input logic signed [ProdWidth:0] value);
    logic signed [ProdWidth:0] top;
    logic signed [ProdWidth:0] bottom;
    top = (ProdWidth + 1)'(64'sh7F_FFFF_FFFF);
    bottom = -top - 1;
    if (value > top) begin
      return slope_t'(top);
    end else if (value < bottom) begin
      return slope_t'(bottom);
    end
    return slope_t'(value);
  endfunction

  function automatic logic signed [47:0] sat48(input logic signed [ConstWidth-1:0] value);
    logic signed [ConstWidth-1:0] top;
    logic signed [ConstWidth-1:0] bottom;
    top = ConstWidth'(64'sh7FFF_FFFF_FFFF);
    bottom = -top - 1;
    if (value > top) begin
      return 48'(top);
    end else if (value < bottom) begin
      return 48'(bottom);
    end
    return 48'(value);
  endfunction

  // NUMERATOR TIMES MANTISSA, CLOCKS 1 AND 2
  // The rounding unit 2^(n+3) is added in the multiplier, because an
  // increment of the whole product does not fit a clock.
  prod_t prod[NumSlopes];
  prod_t round_unit;

  assign round_unit = prod_t'(1) << (32'(n_i) + 3);

  for (genvar i = 0; i < NumSlopes; i++) begin : g_slope_mul
    chr_setup_mul #(
        .AWidth(NumWidth),
        .BWidth(25)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (num_i[i]),
        .b_i  (25'({1'b0, mant_i})),
        .c_i  (round_unit),
        .p_o  (prod[i])
    );
  end

  // ROUNDING AND SIGN, CLOCKS 3 TO 5
  // (v + 2^(n+3)) >>> (n+4) equals ((v >>> (n+3)) + 1) >>> 1, so the shift
  // completes the rounding and clock 4 only holds the result.
  prod_t [NumSlopes-1:0] shifted_d;
  prod_t [NumSlopes-1:0] shifted_q;
  prod_t [NumSlopes-1:0] rounded_d;
  prod_t [NumSlopes-1:0] rounded_q;
  slope_t [NumSlopes-1:0] slope_d;
  slope_t [NumSlopes-1:0] slope_q[SlopeStage:Latency];

  always_comb begin
    for (int i = 0; i < NumSlopes; i++) begin
      shifted_d[i] = prod[i] >>> (side_q[2].n + 4);
      rounded_d[i] = shifted_q[i];
      slope_d[i] = sat40(
        side_q[4].neg ? (ProdWidth + 1)'(prefix_add(
          ~prefix_t'(rounded_q[i]), '0, 1'b1)) : (ProdWidth + 1)'(rounded_q[i])
      );
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      shifted_q <= shifted_d;
      rounded_q <= rounded_d;
    end
  end

  for (genvar k = SlopeStage; k <= Latency; k++) begin : g_slope_ff
    if (k == SlopeStage) begin : g_first
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          slope_q[k] <= slope_d;
        end
      end
    end else begin : g_next
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          slope_q[k] <= slope_q[k-1];
        end
      end
    end
  end

  // PLANE CONSTANT, CLOCKS 6 TO 9
  logic signed [NumPlanes-1:0][ConstWidth-1:0] const_q;

  for (genvar p = 0; p < NumPlanes; p++) begin : g_const
    chr_setup_const #(
        .SlopeWidth(40),
        .CoordWidth(25),
        .ValueWidth(24),
        .ValueShift(16),
        .ConstWidth(ConstWidth)
    ) u_const (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .slope_i(slope_q[SlopeStage][2*p+:2]),
        .x0_i   (side_q[SlopeStage].x0),
        .y0_i   (side_q[SlopeStage].y0),
        .a0_i   (side_q[SlopeStage].a0[p]),
        .const_o(const_q[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NumPlanes; p++) begin
      plane_o[p].c = sat48(const_q[p]);
      plane_o[p].x = slope_q[Latency][2*p];
      plane_o[p].y = slope_q[Latency][2*p+1];
    end
  end

endmodule
