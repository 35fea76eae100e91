// Rows of a product reduced to two carry-save rows
//
// Each level takes every three rows to a sum row and a carry row, and passes the one or two
// rows left over, until two rows remain. Their sum wraps at Width bits like the sum of the
// rows. There is no carry-propagate add here, so the depth grows with the log of the rows.
module tsk_carry_save #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 8
) (
    input  logic [Rows-1:0][Width-1:0] row_i,
    output logic [     1:0][Width-1:0] row_o
);

  `include "tsk_assert.svh"

  // Rows left after a number of levels
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = Rows;
    for (int unsigned l = 0; l < levels; l++) count = count - count / 3;
    return count;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned count;
    int unsigned levels;
    count  = Rows;
    levels = 0;
    for (int unsigned l = 0; l < Rows; l++) begin
      if (count > 2) begin
        count = count - count / 3;
        levels++;
      end
    end
    return levels;
  endfunction

  localparam int unsigned Levels = num_levels();

  `TSK_ASSERT_ELAB(a_rows, Rows >= 2)

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = rows_after(l);

    logic [Count-1:0][Width-1:0] row;

    if (l == 0) begin : g_input
      assign row = row_i;
    end else begin : g_compress
      localparam int unsigned Above = rows_after(l - 1);
      localparam int unsigned Groups = Above / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;

        assign a = g_level[l-1].row[3*g];
        assign b = g_level[l-1].row[3*g+1];
        assign c = g_level[l-1].row[3*g+2];
        assign row[2*g] = a ^ b ^ c;
        assign row[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < Above % 3; r++) begin : g_pass
        assign row[2*Groups+r] = g_level[l-1].row[3*Groups+r];
      end
    end
  end

  assign row_o = g_level[Levels].row[1:0];

endmodule
