// Parallel-prefix adder shared by the wide adds of setup, the rasterizer and the depth test.
package chr_prefix_pkg;

  localparam int unsigned PrefixWidth = 80;  // widest caller, the plane constants of setup

  typedef logic [PrefixWidth-1:0] prefix_t;

  // Wide adds are written as Kogge-Stone trees, because the adders that synthesis infers
  // come out as ripple chains. Callers extend both operands to PrefixWidth and truncate the
  // sum, and synthesis trims the bits above the caller's width.
  function automatic prefix_t prefix_add(input prefix_t a, input prefix_t b,
                                         input logic carry_in);
    prefix_t propagate_bits;
    prefix_t group_generate;
    prefix_t group_propagate;
    propagate_bits = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate_bits[0] & carry_in);
    group_propagate = propagate_bits;

    // A group that already reaches bit 0 has its final generate, so the zeros shifted into
    // its propagate are never read.
    for (int unsigned span = 1; span < PrefixWidth; span *= 2) begin
      group_generate  = group_generate | (group_propagate & (group_generate << span));
      group_propagate = group_propagate & (group_propagate << span);
    end
    return propagate_bits ^ {group_generate[PrefixWidth-2:0], carry_in};
  endfunction

  // Three rows to two in carry-save form, the carries one bit up. Callers extend and truncate
  // the rows as for prefix_add.
  function automatic prefix_t [1:0] carry_save(input prefix_t a, input prefix_t b,
                                               input prefix_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

endpackage
