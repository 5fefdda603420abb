// Z plane evaluated at the sixteen sample positions of a quad, two clocks deep.
module chr_zs_eval
  import chr_pkg::*;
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

  function automatic sum_t scaled(input sum_t value, input logic [3:0] factor);
    sum_t total;
    total = '0;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      if (factor[bit_index]) begin
        total = total + (value <<< bit_index);
      end
    end
    return total;
  endfunction

  function automatic depth_t clamp_depth(input sum_t value);
    sum_t shifted;
    shifted = value >>> 16;
    if (shifted < 0) begin
      return '0;
    end else if (shifted > sum_t'(DepthMax)) begin
      return DepthMax;
    end
    return shifted[23:0];
  endfunction

  // CORNER PRODUCTS
  sum_t corner_d;
  sum_t corner_q;
  sum_t c_q;
  sum_t x_q;
  sum_t y_q;

  assign corner_d = scaled(
      sum_t'($signed(plane_i.x)), qx_i
  ) + scaled(
      sum_t'($signed(plane_i.y)), qy_i
  );

  always_ff @(posedge clk_i) begin
    corner_q <= corner_d;
    c_q      <= sum_t'($signed(plane_i.c));
    x_q      <= sum_t'($signed(plane_i.x));
    y_q      <= sum_t'($signed(plane_i.y));
  end

  // BASE AND OFFSET TERMS
  // A quad step is 32 sample units, and the added half unit rounds.
  sum_t       base_d;
  sum_t       base_q;
  sum_t [7:0] offset_x_d;
  sum_t [7:0] offset_x_q;
  sum_t [7:0] offset_y_d;
  sum_t [7:0] offset_y_q;

  assign base_d = c_q + (corner_q <<< 5) + sum_t'(32768);

  for (genvar index = 0; index < 8; index++) begin : g_offsets
    assign offset_x_d[index] = x_q * sum_t'(OffsetX[index]);
    assign offset_y_d[index] = y_q * sum_t'(OffsetY[index]);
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
    sum_t total;

    assign total = base_q + offset_x_q[Column] + offset_y_q[Row];
    assign depth_o[sample] = clamp_depth(total);
  end

endmodule
