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

    output logic                        valid_o,
    output beat_t                       beat_o,
    output mom_row_t [RowsPerGroup-1:0] strip_o
);

  // Block sums and centres
  logic [2:0] half_in;
  logic block_valid_q;
  beat_t block_beat_q;
  jet_mom_t [RowsPerGroup-1:0][NumBlockSums-1:0] block_q;
  tower_mom_t [RowsPerGroup-1:0][CoreSize-1:0] centre_q;

  assign half_in = 3'(win_half(beat_i.window));

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_block_row
    for (genvar x = 0; x < NumBlockSums; x++) begin : g_block
      jet_mom_t [MaxHalf-1:0] term;

      for (genvar k = 0; k < MaxHalf; k++) begin : g_term
        assign term[k] = (k < half_in) ? widen(rows_i[i][x+k]) : '0;
      end

      always_ff @(posedge clk_i) block_q[i][x] <= mom_add4(term[0], term[1], term[2], term[3]);
    end

    for (genvar c = 0; c < CoreSize; c++) begin : g_centre
      always_ff @(posedge clk_i) centre_q[i][c] <= rows_i[i][CoreLo+c];
    end
  end

  always_ff @(posedge clk_i) block_beat_q <= beat_i;

  // Strips
  logic strip_valid_q;
  beat_t strip_beat_q;
  mom_row_t [RowsPerGroup-1:0] strip_q;

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_strip_row
    for (genvar c = 0; c < CoreSize; c++) begin : g_strip
      localparam int unsigned Col = CoreLo + c;

      jet_mom_t left;

      always_comb begin
        case (block_beat_q.window)
          Win3: left = block_q[i][Col-1];
          Win5: left = block_q[i][Col-2];
          Win7: left = block_q[i][Col-3];
          default: left = block_q[i][Col-4];
        endcase
      end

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
