// Phi strip sums of the tower moments, three rows per beat
//
// The first stage forms block sums B(x) of h towers starting at column x, with h the
// crossing's half window. The second adds B(c - h), the centre tower and B(c + 1) for
// every core column c, which is the W-wide strip around c.
module tsk_jettime_strip
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      valid_i,
    input beat_t     beat_i,
    input mom_rows_t rows_i,

    input logic       bank_i,
    input win_e [1:0] bank_window_i,

    output logic                        valid_o,
    output beat_t                       beat_o,
    output mom_row_t [RowsPerGroup-1:0] strip_o
);

  // Block sums and centres
  logic [MaxHalf-1:0] half_sel;
  logic block_valid_q;
  beat_t block_beat_q;
  jet_mom_t [RowsPerGroup-1:0][NumBlockSums-1:0] block_q;
  tower_mom_t [RowsPerGroup-1:0][CoreSize-1:0] centre_q;

  assign half_sel = MaxHalf'(1) << beat_i.window;

  // Term enables of both banks, registered from the configuration and kept once per row, so
  // that the bank bit of the beat only picks between them. A bank's window changes only while
  // no crossing runs on that bank, many cycles before its first moment beat.
  (* keep *) logic [RowsPerGroup-1:0][1:0][MaxHalf-1:1] term_en_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RowsPerGroup; i++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned k = 1; k < MaxHalf; k++) begin
          term_en_q[i][b][k] <= k < win_half(bank_window_i[b]);
        end
      end
    end
  end

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_block_row
    logic [MaxHalf-1:1] term_en;

    assign term_en = term_en_q[i][bank_i];

    for (genvar x = 0; x < NumBlockSums; x++) begin : g_block
      jet_mom_t [MaxHalf-1:0] term;

      assign term[0] = widen(rows_i[i][x]);

      for (genvar k = 1; k < MaxHalf; k++) begin : g_term
        assign term[k] = term_en[k] ? widen(rows_i[i][x+k]) : '0;
      end

      always_ff @(posedge clk_i) block_q[i][x] <= mom_add4(term[0], term[1], term[2], term[3]);
    end

    for (genvar c = 0; c < CoreSize; c++) begin : g_centre
      always_ff @(posedge clk_i) centre_q[i][c] <= rows_i[i][CoreLo+c];
    end
  end

  always_ff @(posedge clk_i) block_beat_q <= beat_i;

  // The strip select drives every bit of the left operand, so it is registered once per
  // core column and kept apart to hold each copy's fanout to one strip.
  (* keep *) logic [RowsPerGroup-1:0][CoreSize-1:0][MaxHalf-1:0] left_q;

  always_ff @(posedge clk_i) left_q <= {(RowsPerGroup * CoreSize) {half_sel}};

  // Strips
  logic strip_valid_q;
  beat_t strip_beat_q;
  mom_row_t [RowsPerGroup-1:0] strip_q;

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_strip_row
    for (genvar c = 0; c < CoreSize; c++) begin : g_strip
      localparam int unsigned Col = CoreLo + c;

      jet_mom_t left;

      assign left = mom_pick(
          left_q[i][c], block_q[i][Col-1], block_q[i][Col-2], block_q[i][Col-3], block_q[i][Col-4]
      );

      always_ff @(posedge clk_i) begin
        strip_q[i][c] <= mom_add3(left, widen(centre_q[i][c]), block_q[i][Col+1]);
      end
    end
  end

  always_ff @(posedge clk_i) strip_beat_q <= block_beat_q;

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
  assign beat_o  = strip_beat_q;
  assign strip_o = strip_q;

endmodule
