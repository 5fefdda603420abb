// Rows of a sum reduced to two in carry-save form by levels of full adders.
module chr_setup_csa
  import chr_prefix_pkg::*;
#(
    parameter int unsigned NumRows = 3,
    parameter int unsigned Width   = 8
) (
    input  logic [NumRows-1:0][Width-1:0] rows_i,
    output logic [        1:0][Width-1:0] saved_o
);

  typedef logic [Width-1:0] row_t;

  // Three rows at a time, while more than two are left
  function automatic row_t [1:0] reduce(input row_t [NumRows-1:0] rows_in);
    row_t [NumRows-1:0] rows;
    int unsigned count;
    rows  = rows_in;
    count = NumRows;
    for (int unsigned level = 0; level < NumRows; level++) begin
      if (count > 2) begin
        row_t [NumRows-1:0] next;
        int unsigned next_count;
        next = '0;
        next_count = 0;
        for (int unsigned index = 0; index < NumRows; index += 3) begin
          if (index + 2 < count) begin
            prefix_t [1:0] pair;
            pair = carry_save(prefix_t'(rows[index]), prefix_t'(rows[index+1]),
                              prefix_t'(rows[index+2]));
            next[next_count]   = row_t'(pair[0]);
            next[next_count+1] = row_t'(pair[1]);
            next_count += 2;
          end else begin
            for (int unsigned rest = index; rest < index + 3; rest++) begin
              if (rest < count) begin
                next[next_count] = rows[rest];
                next_count += 1;
              end
            end
          end
        end
        rows  = next;
        count = next_count;
      end
    end
    return {rows[1], rows[0]};
  endfunction

  if (NumRows < 2) begin : g_rows_check
    $error("chr_setup_csa: at least two rows are needed");
  end

  if (Width > PrefixWidth) begin : g_width_check
    $error("chr_setup_csa: rows wider than the prefix package");
  end

  assign saved_o = reduce(rows_i);

endmodule
