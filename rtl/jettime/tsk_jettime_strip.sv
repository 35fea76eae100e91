// Phi strip sums of the tower moments, three rows per beat
//
// The first stage forms block sums B(x) of h towers starting at column x, with h the
// crossing's half window. The second adds B(c - h), the centre tower and B(c + 1) for
// every core column c, which is the W-wide strip around c.
module tsk_jettime_strip
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
#(
    parameter int unsigned Cols = CoreSize
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                   valid_i,
    input beat_t                                                  beat_i,
    input tower_mom_t [RowsPerGroup-1:0][CoreLo+Cols+MaxHalf-1:0] rows_i,

    input logic [RowsPerGroup-1:0][CoreLo+Cols:0][MaxHalf-1:1] term_en_i,

    output logic                                     valid_o,
    output beat_t                                    beat_o,
    output jet_mom_t    [RowsPerGroup-1:0][Cols-1:0] strip_o,
    output window_ctl_t [        Cols-1:0]           window_ctl_o
);

  // Block sums up to the last one a built strip reads
  localparam int unsigned Blocks = CoreLo + Cols + 1;

  // Block sums and centres
  logic [MaxHalf-1:0] half_sel;
  logic block_valid_q;
  beat_t block_beat_q;
  jet_mom_t [RowsPerGroup-1:0][Blocks-1:0] block_q;
  tower_mom_t [RowsPerGroup-1:0][Cols-1:0] centre_q;

  assign half_sel = MaxHalf'(1) << beat_i.window;

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_block_row
    for (genvar x = 0; x < Blocks; x++) begin : g_block
      jet_mom_t [MaxHalf-1:0] term;

      assign term[0] = widen(rows_i[i][x]);

      for (genvar k = 1; k < MaxHalf; k++) begin : g_term
        assign term[k] = term_en_i[i][x][k] ? widen(rows_i[i][x+k]) : '0;
      end

      jet_mom_t sum;

      tsk_jettime_mom_add u_sum (
          .term_i(term),
          .sum_o (sum)
      );

      always_ff @(posedge clk_i) block_q[i][x] <= sum;
    end

    for (genvar c = 0; c < Cols; c++) begin : g_centre
      always_ff @(posedge clk_i) centre_q[i][c] <= rows_i[i][CoreLo+c];
    end
  end

  always_ff @(posedge clk_i) block_beat_q <= beat_i;

  // The strip select drives every bit of the left operand, so it is registered once per
  // strip and word slice and kept apart to hold each copy's fanout to one slice.
  mom_en_t [MaxHalf-1:0] half_en;
  (* keep *) mom_en_t [RowsPerGroup-1:0][Cols-1:0][MaxHalf-1:0] left_q;

  for (genvar k = 0; k < MaxHalf; k++) begin : g_half_en
    assign half_en[k] = {MomSlices{half_sel[k]}};
  end

  always_ff @(posedge clk_i) left_q <= {(RowsPerGroup * Cols) {half_en}};

  // Strips
  logic strip_valid_q;
  beat_t strip_beat_q;
  jet_mom_t [RowsPerGroup-1:0][Cols-1:0] strip_q;

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_strip_row
    for (genvar c = 0; c < Cols; c++) begin : g_strip
      localparam int unsigned Col = CoreLo + c;

      jet_mom_t left;
      jet_mom_t sum;

      assign left = mom_pick(
          left_q[i][c], block_q[i][Col-1], block_q[i][Col-2], block_q[i][Col-3], block_q[i][Col-4]
      );

      tsk_jettime_mom_add u_sum (
          .term_i({jet_mom_t'(0), block_q[i][Col+1], widen(centre_q[i][c]), left}),
          .sum_o (sum)
      );

      always_ff @(posedge clk_i) strip_q[i][c] <= sum;
    end
  end

  always_ff @(posedge clk_i) strip_beat_q <= block_beat_q;

  // The eta sums take their window decode from registers, one copy per core column, row and
  // word slice, so that no sum waits for the decode. Each column decodes its own copy of the
  // window to keep the decode nets short.
  (* keep *) win_e [Cols-1:0] block_window_q;
  (* keep *) window_ctl_t [Cols-1:0] window_ctl_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Cols; c++) block_window_q[c] <= beat_i.window;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Cols; c++) begin
      for (int unsigned j = 0; j <= RowsPerGroup; j++) begin
        for (int unsigned d = 2; d <= MaxHalf; d++) begin
          window_ctl_q[c].reach[j][d] <= {MomSlices{win_half(block_window_q[c]) >= d}};
        end
      end
      for (int unsigned r = 0; r < RowsPerGroup; r++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          window_ctl_q[c].done[r][k] <= {DoneSlices{block_window_q[c] == win_e'(k)}};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
      strip_valid_q <= 1'b0;
    end else begin
      block_valid_q <= valid_i;
      strip_valid_q <= block_valid_q;
    end
  end

  assign valid_o = strip_valid_q;
  assign beat_o = strip_beat_q;
  assign strip_o = strip_q;
  assign window_ctl_o = window_ctl_q;

endmodule
