// Eta sums of the strips and their capture at the seeds
//
// Each beat brings strip rows 3t to 3t+2. Accumulator u holds row 3t + u - 4, takes the
// beat rows within h of it and moves down three places per beat, so a row is finished when
// the beat reaches row r + h. The three rows finished in a beat are registered with their
// seeds from the crossing's map, and a cycle later the seed of every 2 x 2 block picks its
// column into the capture registers.
module tsk_jettime_eta
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
#(
    parameter int unsigned Cols = CoreSize
) (
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                     valid_i,
    input beat_t                                    beat_i,
    input jet_mom_t    [RowsPerGroup-1:0][Cols-1:0] strip_i,
    input window_ctl_t [        Cols-1:0]           window_ctl_i,

    output row_index_t [RowsPerGroup-1:0]           done_row_o,
    input  logic       [RowsPerGroup-1:0][Cols-1:0] done_seeds_i,

    output logic                                          capture_valid_o,
    output logic                                          capture_last_o,
    output seq_t                                          capture_seq_o,
    output row_index_t     [RowsPerGroup-1:0]             capture_row_o,
    output logic           [RowsPerGroup-1:0][Cols/2-1:0] capture_we_o,
    output capture_entry_t [RowsPerGroup-1:0][Cols/2-1:0] capture_entry_o
);

  `include "tsk_assert.svh"

  localparam int unsigned LastPos = NumPositions - 1;

  logic [2:0] half;
  jet_mom_t [LastPos:0][Cols-1:0] sums;
  jet_mom_t [LastPos:FirstHeld][Cols-1:0] held_q;

  assign half = 3'(win_half(beat_i.window));

  // Accumulators
  for (genvar u = 0; u < NumPositions; u++) begin : g_pos
    for (genvar c = 0; c < Cols; c++) begin : g_col
      jet_mom_t prev;
      jet_mom_t [RowsPerGroup-1:0] term;

      // The row in place u + 3 was started last beat when its window reached that beat
      if (u <= RowsPerGroup + 1) begin : g_prev
        assign prev = held_q[u+RowsPerGroup][c];
      end else if (u + RowsPerGroup <= LastPos) begin : g_prev_near
        assign prev = mom_gate(
            window_ctl_i[c].reach[RowsPerGroup][u-RowsPerGroup], held_q[u+RowsPerGroup][c]
        );
      end else begin : g_fresh
        assign prev = '0;
      end

      for (genvar i = 0; i < RowsPerGroup; i++) begin : g_term
        localparam int unsigned Dist = (i + MaxHalf >= u) ? i + MaxHalf - u : u - i - MaxHalf;

        if (Dist <= 1) begin : g_next
          assign term[i] = strip_i[i][c];
        end else if (Dist <= MaxHalf) begin : g_near
          assign term[i] = mom_gate(window_ctl_i[c].reach[i][Dist], strip_i[i][c]);
        end else begin : g_far
          assign term[i] = '0;
        end
      end

      tsk_jettime_mom_add u_sum (
          .term_i({term[2], term[1], term[0], prev}),
          .sum_o (sums[u][c])
      );
    end

    if (u >= FirstHeld) begin : g_held
      always_ff @(posedge clk_i) begin
        if (valid_i) held_q[u] <= sums[u];
      end
    end
  end

  // Rows finished this beat
  jet_mom_t [RowsPerGroup-1:0][Cols-1:0] done;

  for (genvar s = 0; s < RowsPerGroup; s++) begin : g_done
    for (genvar c = 0; c < Cols; c++) begin : g_col
      assign done[s][c] = done_pick(
          window_ctl_i[c].done[s], sums[s+3][c], sums[s+2][c], sums[s+1][c], sums[s][c]
      );
    end

    assign done_row_o[s] = row_index_t'(3 * beat_i.group) + row_index_t'(s) - row_index_t'(half);
  end

  // Finished rows and their seeds. The odd-column seed steers a whole moment word in the
  // pick, so it is registered once per word slice and kept apart.
  logic done_valid_q;
  logic done_last_q;
  seq_t done_seq_q;
  row_index_t [RowsPerGroup-1:0] done_row_q;
  logic [RowsPerGroup-1:0][Cols-1:0] done_seeds_q;
  jet_mom_t [RowsPerGroup-1:0][Cols-1:0] done_q;
  (* keep *) mom_en_t [RowsPerGroup-1:0][Cols/2-1:0] odd_seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_valid_q <= 1'b0;
    else done_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    done_last_q  <= beat_i.group == 3'(NumRowGroups - 1);
    done_seq_q   <= beat_i.seq;
    done_row_q   <= done_row_o;
    done_seeds_q <= done_seeds_i;
    done_q       <= done;
    for (int unsigned s = 0; s < RowsPerGroup; s++) begin
      for (int unsigned j = 0; j < Cols / 2; j++) begin
        odd_seed_q[s][j] <= {MomSlices{done_seeds_i[s][2*j+1]}};
      end
    end
  end

  // Seed pick
  logic capture_valid_q;
  logic capture_last_q;
  seq_t capture_seq_q;
  row_index_t [RowsPerGroup-1:0] capture_row_q;
  logic [RowsPerGroup-1:0][Cols/2-1:0] capture_we_q;
  capture_entry_t [RowsPerGroup-1:0][Cols/2-1:0] capture_entry_q;

  for (genvar s = 0; s < RowsPerGroup; s++) begin : g_pick_row
    for (genvar j = 0; j < Cols / 2; j++) begin : g_pick
      logic [1:0] seeds;

      assign seeds = done_seeds_q[s][2*j+:2];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) capture_we_q[s][j] <= 1'b0;
        else capture_we_q[s][j] <= done_valid_q && (seeds != '0);
      end

      always_ff @(posedge clk_i) begin
        capture_entry_q[s][j].tag <= done_seq_q[$clog2(CaptureDepth)];
        capture_entry_q[s][j].pos <= {done_row_q[s][0], seeds[1]};
        capture_entry_q[s][j].mom <= seed_pick(odd_seed_q[s][j], done_q[s][2*j+1], done_q[s][2*j]);
      end

      `TSK_ASSERT_NEVER(a_two_seeds, valid_i && (done_seeds_i[s][2*j+:2] == 2'b11))
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) capture_valid_q <= 1'b0;
    else capture_valid_q <= done_valid_q;
  end

  always_ff @(posedge clk_i) begin
    capture_last_q <= done_last_q;
    capture_seq_q  <= done_seq_q;
    capture_row_q  <= done_row_q;
  end

  assign capture_valid_o = capture_valid_q;
  assign capture_last_o  = capture_last_q;
  assign capture_seq_o   = capture_seq_q;
  assign capture_row_o   = capture_row_q;
  assign capture_we_o    = capture_we_q;
  assign capture_entry_o = capture_entry_q;

  // A seed's entry holds the registered sum of its own column. The checks name module-level
  // signals only, because Verilator 5.052 shares the $past register of a generate-local net
  // between the loop's instances.
  for (genvar s = 0; s < RowsPerGroup; s++) begin : g_seed_row
    for (genvar c = 0; c < Cols; c++) begin : g_seed_col
      `TSK_ASSERT(a_seed_write,
                  done_valid_q && done_seeds_q[s][c] |=> capture_we_q[s][c/2]
                  && (capture_entry_q[s][c/2].pos[0] == c[0]))
      `TSK_ASSERT(
          a_seed_sum,
          done_valid_q && done_seeds_q[s][c] |=> capture_entry_q[s][c/2].mom == $past(done_q[s][c]))
    end
  end

  `TSK_ASSERT(
      a_beat_order,
      valid_i && (beat_i.group != 3'(NumRowGroups - 1)) |=> valid_i && (beat_i.group == $past
      (beat_i.group) + 3'd1))

endmodule
