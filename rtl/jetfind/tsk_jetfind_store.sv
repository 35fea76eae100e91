// Store of the previous crossing's corrected map
//
// The ET' rows from the pile-up stage are kept for one crossing, one entry per row group.
// While a beat of crossing N leaves the pile-up stage, the entry of its group still holds
// crossing N-1 and has been read a cycle earlier, so the read is registered and lines up
// with the current rows. The tag names the crossing whose last beat was written, and a
// crossing uses the map only when the tag holds the one launched just before it.
module tsk_jetfind_store
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
#(
    parameter int unsigned StoredCols = NumCols
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the beat position is read
    // verilator lint_off UNUSEDSIGNAL
    input beat_t          beat_i,
    // verilator lint_on UNUSEDSIGNAL
    input ctx_t     [1:0] ctx_i,
    input et_rows_t       et_rows_i,

    output et_rows_t       prev_rows_o,
    output logic     [1:0] prev_used_o
);

  `include "tsk_assert.svh"

  localparam int unsigned WriteStage = PileupStages;
  localparam int unsigned ReadStage = PileupStages - 1;
  localparam int unsigned TagStage = PileupStages - 2;
  localparam logic [GroupW-1:0] LastGroup = GroupW'(NumRowGroups - 1);

  `TSK_ASSERT_ELAB(a_stored_cols, StoredCols >= 1 && StoredCols <= NumCols)
  `TSK_ASSERT_ELAB(a_stages, PileupStages >= 3)

  // Beat position alongside the pile-up stages
  logic [WriteStage:1] valid_q;
  logic [WriteStage:1][GroupW-1:0] group_q;
  logic [WriteStage:1] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      group_q <= '0;
      entry_q <= '0;
    end else begin
      valid_q <= {valid_q[WriteStage-1:1], beat_i.valid};
      group_q <= {group_q[WriteStage-1:1], beat_i.group};
      entry_q <= {entry_q[WriteStage-1:1], beat_i.entry};
    end
  end

  // Tag
  logic tag_valid_q;
  seq_t tag_seq_q;
  logic write;
  logic last_write;

  assign write = valid_q[WriteStage];
  assign last_write = write && group_q[WriteStage] == LastGroup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
      tag_seq_q   <= '0;
    end else if (last_write) begin
      tag_valid_q <= 1'b1;
      tag_seq_q   <= ctx_i[entry_q[WriteStage]].seq;
    end
  end

  // Whether the previous map counts, taken at the first beat of each crossing
  logic tag_first;
  seq_t tag_seq;
  logic counts;
  logic [1:0] used_q;

  assign tag_first = ctx_i[entry_q[TagStage]].first;
  assign tag_seq = ctx_i[entry_q[TagStage]].seq;
  assign counts = !tag_first && tag_valid_q && tag_seq_q == tag_seq - seq_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (valid_q[TagStage] && group_q[TagStage] == '0) begin
      used_q[entry_q[TagStage]] <= counts;
    end
  end

  assign prev_used_o = used_q;

  // Map entries, read a cycle before the write of the same group
  logic [NumRowGroups-1:0][RowsPerGroup-1:0][StoredCols-1:0][TowerEtW-1:0] map_q;
  logic [RowsPerGroup-1:0][StoredCols-1:0][TowerEtW-1:0] read_rows;
  seq_t read_seq;
  logic read_used;
  logic [2**(RowW-2)-1:0][LaneBlockCols-1:0] lane_blocks;
  et_rows_t prev_rows;
  et_rows_t prev_rows_q;

  always_ff @(posedge clk_i) begin
    if (write) begin
      for (int k = 0; k < RowsPerGroup; k++) begin
        for (int c = 0; c < int'(StoredCols); c++) begin
          map_q[group_q[WriteStage]][k][c] <= et_rows_i[k][c];
        end
      end
    end
  end

  assign read_rows = map_q[group_q[ReadStage]];
  assign read_seq = ctx_i[entry_q[ReadStage]].seq;
  assign read_used = valid_q[ReadStage] && used_q[entry_q[ReadStage]];
  assign lane_blocks = $bits(lane_blocks)'(ctx_i[entry_q[ReadStage]].lane_mask);

  // Towers of lanes masked in the reading crossing count as zero, and so does every tower
  // when the map does not count. The map is never reset, so no other value may pass.
  always_comb begin
    prev_rows = '0;
    for (int k = 0; k < RowsPerGroup; k++) begin
      logic [RowW-3:0] block_row;
      block_row = (RowW - 2)'((RowsPerGroup * group_q[ReadStage] + k) >> 2);
      for (int c = 0; c < int'(StoredCols); c++) begin
        if (read_used && !lane_blocks[block_row][c/4]) prev_rows[k][c] = read_rows[k][c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prev_rows_q <= prev_rows;
  end

  assign prev_rows_o = prev_rows_q;

  // Map checks
  logic write_used;

  assign write_used = write && used_q[entry_q[WriteStage]];

  `TSK_ASSERT(a_plane_zero, !write_used |-> prev_rows_q == '0)
  `TSK_ASSERT(a_read_tagged, read_used |-> tag_valid_q)
  `TSK_ASSERT(a_tag_previous, read_used |-> tag_seq_q == read_seq - seq_t'(1))
  `TSK_ASSERT(a_rows_known, write |-> !$isunknown(prev_rows_q))

`ifndef SYNTHESIS
  // Sequence count of the crossing that wrote each entry
  logic [NumRowGroups-1:0] written_q;
  seq_t [NumRowGroups-1:0] written_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (write) begin
      written_q[group_q[WriteStage]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) written_seq_q[group_q[WriteStage]] <= ctx_i[entry_q[WriteStage]].seq;
  end

  logic read_previous;

  assign read_previous = written_q[group_q[ReadStage]]
      && written_seq_q[group_q[ReadStage]] == read_seq - seq_t'(1);

  `TSK_ASSERT(a_read_previous, read_used |-> read_previous)
`endif

endmodule
