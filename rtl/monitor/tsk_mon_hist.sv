// Time histograms of all slices, their bank roles and clear passes
//
// Every slice has a live, a snapshot and a clearing bank. At the first cell slot of a crossing
// 0 the live bank goes to clearing, or to the snapshot when the crossing carries the snapshot
// mark, and the clean bank becomes live. A clear pass writes zeros over a bank in 256 cycles
// and starts a few cycles after the swap, once the increments of the old orbit have landed.
// Reads take the snapshot code words of the three slices that hold a ring into registers,
// decode them in the next cycle and add them in the one after. The servo's count ports go
// straight through to the slices. Every read of a count word is reported here, three cycles
// after its RAM cycle, with the upset enable of that cycle.
module tsk_mon_hist
  import tsk_pkg::*;
#(
    // Slices built, fewer only in the reduced-size layout build
    parameter int unsigned BuiltSlices = NumSlices
) (
    input logic clk_i,
    input logic rst_ni,

    input corr_cell_t [NumSlices-1:0] corr_i,
    input logic       [NumSlices-1:0] corr_mark_i,
    input logic                       corr_start_i,
    input logic                       corr_first_i,
    input logic                       corr_snap_i,
    input cfg_t       [          1:0] cfg_i,

    input logic snap_release_i,

    input  logic                        read_i,
    input  logic [            RowW-1:0] read_ring_i,
    input  logic [$clog2(HistBins)-1:0] read_bin_i,
    output logic                        read_done_o,
    output logic                        read_err_o,
    output logic [      HistCountW-1:0] read_data_o,

    input  servo_filter_t                    servo_filter_i,
    input  servo_count_req_t [NumSlices-1:0] servo_count_i,
    output servo_count_t     [NumSlices-1:0] servo_count_o,
    output logic             [NumSlices-1:0] servo_count_bad_o,

    input  logic          upset_en_i,
    input  mem_init_t     mem_init_i,
    output upset_report_t upset_o
);

  `include "tsk_assert.svh"

  localparam int unsigned NumBanks = 3;
  localparam int unsigned BankW = 2;
  localparam int unsigned HistWords = 4 * HistBins;
  localparam int unsigned AddrW = $clog2(HistWords);
  localparam int unsigned BinW = $clog2(HistBins);
  localparam int unsigned SlicesPerRow = LaneBlockCols / 2;
  localparam int unsigned BlockRowW = $clog2(LaneBlockRows);
  localparam int unsigned ClearDelay = 4;
  localparam int unsigned SumW = HistCountW + 2;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [AddrW-1:0] addr_t;

  // Bank roles
  bank_t live_q;
  bank_t clear_q;
  bank_t snap_q;
  logic  rotate;
  logic  rotate_snap;
  bank_t cell_bank;

  assign rotate = corr_start_i && corr_first_i;
  assign rotate_snap = rotate && corr_snap_i;
  assign cell_bank = rotate ? clear_q : live_q;

  // Clear passes, one per bank. Banks 0 and 2 are cleared after reset, and bank 1, live first,
  // counts its unwritten words as zero instead.
  logic [NumBanks-1:0] clear_active_q;
  addr_t [NumBanks-1:0] clear_ptr_q;
  logic [$clog2(ClearDelay+1)-1:0] clear_wait_q;
  bank_t clear_next_q;
  logic snap_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= bank_t'(0);
      clear_q <= bank_t'(1);
      snap_q <= bank_t'(2);
      clear_active_q <= 3'b101;
      clear_ptr_q <= '0;
      clear_wait_q <= '0;
      clear_next_q <= '0;
      snap_held_q <= 1'b0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (clear_active_q[b]) begin
          clear_ptr_q[b] <= clear_ptr_q[b] + addr_t'(1);
          if (clear_ptr_q[b] == '1) clear_active_q[b] <= 1'b0;
        end
      end
      if (clear_wait_q != '0) clear_wait_q <= clear_wait_q - 1'b1;
      if (clear_wait_q == 1) begin
        clear_active_q[clear_next_q] <= 1'b1;
        clear_ptr_q[clear_next_q] <= '0;
      end

      if (rotate) begin
        live_q <= clear_q;
        clear_wait_q <= ($clog2(ClearDelay + 1))'(ClearDelay);
        if (rotate_snap) begin
          snap_q <= live_q;
          clear_q <= snap_q;
          clear_next_q <= snap_q;
        end else begin
          clear_q <= live_q;
          clear_next_q <= live_q;
        end
      end

      if (rotate_snap) snap_held_q <= 1'b1;
      else if (snap_release_i) snap_held_q <= 1'b0;
    end
  end

  // Reads of the snapshot bank wait for the increments that may still use its read port
  logic read_pend_q;
  logic read_issue;
  logic read_row_sel_q;
  logic read_decode_q;
  logic read_add_q;
  logic [BlockRowW-1:0] read_row_q;
  logic [1:0] read_ring_q;
  logic [BinW-1:0] read_bin_q;
  logic [NumSlices-1:0] slice_busy;
  logic [NumSlices-1:0][HistCodeW-1:0] slice_code;
  logic [NumSlices-1:0] slice_zero;
  logic [SlicesPerRow-1:0][HistCodeW-1:0] row_code;
  logic [SlicesPerRow-1:0] row_zero;
  logic [SlicesPerRow-1:0][HistCodeW-1:0] row_code_q;
  logic [SlicesPerRow-1:0] row_zero_q;
  logic [SlicesPerRow-1:0][HistCountW-1:0] row_decoded;
  logic [SlicesPerRow-1:0] row_single;
  logic [SlicesPerRow-1:0] row_double;
  logic [SlicesPerRow-1:0][HistCountW-1:0] row_data_q;
  logic [SlicesPerRow-1:0] row_single_q;
  logic [SlicesPerRow-1:0] row_double_q;
  logic read_done_q;
  logic read_err_q;
  logic [HistCountW-1:0] read_data_q;
  logic [SumW-1:0] read_sum;

  // Reads of the slices, for the reports
  logic [NumSlices-1:0] hist_used;
  bank_t [NumSlices-1:0] hist_used_bank;
  addr_t [NumSlices-1:0] hist_used_addr;
  logic [NumSlices-1:0] hist_used_single;
  logic [NumSlices-1:0] hist_used_double;
  logic [NumSlices-1:0] servo_used;
  logic [NumSlices-1:0][ServoChannelW-1:0] servo_used_channel;
  logic [NumSlices-1:0] servo_used_single;
  logic [NumSlices-1:0] servo_used_double;

  assign read_issue = read_pend_q && (slice_busy == '0);

  `TSK_ASSERT_ELAB(a_built_slices, BuiltSlices >= 1 && BuiltSlices <= NumSlices)

  for (genvar s = 0; s < BuiltSlices; s++) begin : g_slice
    tsk_mon_hist_slice u_slice (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .cell_i              (corr_i[s]),
        .cell_mark_i         (corr_mark_i[s]),
        .cell_bank_i         (cell_bank),
        .cfg_i               (cfg_i),
        .clear_active_i      (clear_active_q),
        .clear_ptr_i         (clear_ptr_q),
        .read_i              (read_issue && 32'(read_row_q) == s / SlicesPerRow),
        .read_bank_i         (snap_q),
        .read_addr_i         ({read_ring_q, read_bin_q}),
        .read_code_o         (slice_code[s]),
        .read_zero_o         (slice_zero[s]),
        .read_port_busy_o    (slice_busy[s]),
        .servo_filter_i      (servo_filter_i),
        .servo_count_i       (servo_count_i[s]),
        .servo_count_o       (servo_count_o[s]),
        .servo_count_bad_o   (servo_count_bad_o[s]),
        .mem_init_i          (mem_init_i),
        .hist_used_o         (hist_used[s]),
        .hist_used_bank_o    (hist_used_bank[s]),
        .hist_used_addr_o    (hist_used_addr[s]),
        .hist_used_single_o  (hist_used_single[s]),
        .hist_used_double_o  (hist_used_double[s]),
        .servo_used_o        (servo_used[s]),
        .servo_used_channel_o(servo_used_channel[s]),
        .servo_used_single_o (servo_used_single[s]),
        .servo_used_double_o (servo_used_double[s])
    );
  end

  // A slice left out counts nothing and reads as zero
  for (genvar s = BuiltSlices; s < NumSlices; s++) begin : g_absent_slice
    assign slice_code[s] = '0;
    assign slice_zero[s] = 1'b1;
    assign slice_busy[s] = 1'b0;
    assign servo_count_o[s] = '0;
    assign servo_count_bad_o[s] = 1'b0;
    assign hist_used[s] = 1'b0;
    assign hist_used_bank[s] = '0;
    assign hist_used_addr[s] = '0;
    assign hist_used_single[s] = 1'b0;
    assign hist_used_double[s] = 1'b0;
    assign servo_used[s] = 1'b0;
    assign servo_used_channel[s] = '0;
    assign servo_used_single[s] = 1'b0;
    assign servo_used_double[s] = 1'b0;

    logic unused_slice;
    assign unused_slice = ^{corr_i[s], corr_mark_i[s], servo_count_i[s]};
  end

  always_comb begin
    row_code = '0;
    row_zero = '1;
    for (int r = 0; r < LaneBlockRows; r++) begin
      if (read_row_q == BlockRowW'(r)) begin
        for (int k = 0; k < SlicesPerRow; k++) begin
          row_code[k] = slice_code[SlicesPerRow*r+k];
          row_zero[k] = slice_zero[SlicesPerRow*r+k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_row_sel_q) begin
      row_code_q <= row_code;
      row_zero_q <= row_zero;
    end
  end

  // Decode of the three words, where a word still treated as zero uses no RAM word
  for (genvar k = 0; k < SlicesPerRow; k++) begin : g_read_decode
    logic [HistCountW-1:0] decoded;
    logic single;
    logic double;

    tsk_secded_dec #(
        .DataW(HistCountW)
    ) u_decode (
        .code_i  (row_code_q[k]),
        .data_o  (decoded),
        .single_o(single),
        .double_o(double)
    );

    assign row_decoded[k] = (row_zero_q[k] || double) ? '0 : decoded;
    assign row_single[k]  = !row_zero_q[k] && single;
    assign row_double[k]  = !row_zero_q[k] && double;
  end

  always_ff @(posedge clk_i) begin
    if (read_decode_q) begin
      row_data_q   <= row_decoded;
      row_single_q <= row_single;
      row_double_q <= row_double;
    end
  end

  always_comb begin
    read_sum = '0;
    for (int k = 0; k < SlicesPerRow; k++) read_sum += SumW'(row_data_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pend_q <= 1'b0;
      read_row_sel_q <= 1'b0;
      read_decode_q <= 1'b0;
      read_add_q <= 1'b0;
      read_done_q <= 1'b0;
      read_err_q <= 1'b0;
      read_data_q <= '0;
      read_row_q <= '0;
      read_ring_q <= '0;
      read_bin_q <= '0;
    end else begin
      if (read_i) begin
        read_pend_q <= 1'b1;
        read_ring_q <= read_ring_i[1:0];
        read_row_q  <= BlockRowW'(read_ring_i >> 2);
        read_bin_q  <= read_bin_i;
      end else if (read_issue) begin
        read_pend_q <= 1'b0;
      end
      read_row_sel_q <= read_issue;
      read_decode_q <= read_row_sel_q;
      read_add_q <= read_decode_q;
      read_done_q <= read_add_q;
      read_err_q <= 1'b0;
      read_data_q <= '0;
      if (read_add_q) begin
        read_err_q <= row_double_q != '0;
        if (row_double_q == '0) begin
          read_data_q <= (read_sum > SumW'({HistCountW{1'b1}})) ? '1 : read_sum[HistCountW-1:0];
        end
      end
    end
  end

  // Reports. Every source is three cycles after its RAM read here, so the enable of the read
  // cycle is three cycles old.
  logic [2:0] upset_en_q;
  upset_report_t report;
  upset_report_t upset_q;
  logic [NumSlices-1:0] hist_found;
  logic [NumSlices-1:0][UpsetAddrW-1:0] hist_found_addr;
  logic [UpsetAddrW-1:0] read_found_addr;

  assign read_found_addr = UpsetAddrW'({snap_q, read_ring_q, read_bin_q});

  always_comb begin
    hist_found = '0;
    hist_found_addr = '0;
    for (int s = 0; s < NumSlices; s++) begin
      if (hist_used[s] && hist_used_double[s]) begin
        hist_found[s] = 1'b1;
        hist_found_addr[s] = UpsetAddrW'({hist_used_bank[s], hist_used_addr[s]});
      end
    end
    for (int r = 0; r < LaneBlockRows; r++) begin
      for (int k = 0; k < SlicesPerRow; k++) begin
        if (read_add_q && read_row_q == BlockRowW'(r) && row_double_q[k] &&
            (!hist_found[SlicesPerRow*r+k] ||
             read_found_addr < hist_found_addr[SlicesPerRow*r+k])) begin
          hist_found[SlicesPerRow*r+k] = 1'b1;
          hist_found_addr[SlicesPerRow*r+k] = read_found_addr;
        end
      end
    end
  end

  always_comb begin
    report = '0;
    for (int s = 0; s < NumSlices; s++) begin
      report.corrected += UpsetCountW'(hist_used[s] && hist_used_single[s]);
      report.corrected += UpsetCountW'(servo_used[s] && servo_used_single[s]);
      report.uncorrectable += UpsetCountW'(hist_used[s] && hist_used_double[s]);
      report.uncorrectable += UpsetCountW'(servo_used[s] && servo_used_double[s]);
    end
    for (int k = 0; k < SlicesPerRow; k++) begin
      report.corrected += UpsetCountW'(read_add_q && row_single_q[k]);
      report.uncorrectable += UpsetCountW'(read_add_q && row_double_q[k]);
    end

    // The lowest table, then the lowest copy, wins
    for (int s = NumSlices - 1; s >= 0; s--) begin
      if (servo_used[s] && servo_used_double[s]) begin
        report.found  = 1'b1;
        report.memory = MemServoCount;
        report.copy   = UpsetCopyW'(s);
        report.addr   = UpsetAddrW'(servo_used_channel[s]);
      end
    end
    for (int s = NumSlices - 1; s >= 0; s--) begin
      if (hist_found[s]) begin
        report.found  = 1'b1;
        report.memory = MemHist;
        report.copy   = UpsetCopyW'(s);
        report.addr   = hist_found_addr[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_en_q <= '0;
      upset_q <= '0;
    end else begin
      upset_en_q <= {upset_en_q[1:0], upset_en_i};
      upset_q <= upset_en_q[2] ? report : '0;
    end
  end

  assign upset_o = upset_q;

  assign read_done_o = read_done_q;
  assign read_err_o = read_err_q;
  assign read_data_o = read_data_q;

  // Bank roles. Verilator takes the disable condition of an assertion for a synchronous use
  // of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT(a_live_clean, rotate |-> !clear_active_q[clear_q] && clear_wait_q == '0)
  `TSK_ASSERT(a_snap_released, rotate_snap |-> !snap_held_q)
  `TSK_ASSERT(a_roles_distinct, live_q != clear_q && live_q != snap_q && clear_q != snap_q)
  `TSK_ASSERT(
      a_read_single,
      read_i |-> !read_pend_q && !read_row_sel_q && !read_decode_q && !read_add_q && !read_done_q)
  `TSK_ASSERT(a_read_err_zero, read_err_q |-> read_done_q && read_data_q == '0)
  `TSK_ASSERT(a_found_counted, upset_q.found |-> upset_q.uncorrectable != '0)
  `TSK_ASSERT(a_report_gated, !upset_en_q[2] |=> upset_q == '0)
  `TSK_ASSERT_KNOWN(a_upset_en_known, upset_en_i)
  `TSK_ASSERT(a_read_ring, read_i |-> read_ring_i < RowW'(NumRows))
  // verilator lint_on SYNCASYNCNET

endmodule
