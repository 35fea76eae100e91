// Time correction of one lane pair
//
// Each cycle one cell reads its channel offset, walk and path length from the slice's own
// LUT copies and subtracts them and its crossing's event time. The offset is read at the
// cell's offset bank and the other two tables at its configuration bank. The words are
// stored as code words and decoded into a register of their own, since the decode and the
// sums do not fit one cycle together. A cell that uses an uncorrectable word leaves as
// saturated. The LUT bus, the calibration servo, memory initialization and the scrubbers get
// the RAMs only in cycles where the cell is invalid. Five cycles from cell_i to corr_o.
module tsk_tcorr_slice
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WalkEntries),
    localparam int unsigned OffsetAddrW = $clog2(2 * OffsetSliceEntries),
    localparam int unsigned WalkAddrW   = $clog2(2 * WalkEntries),
    localparam int unsigned PathAddrW   = $clog2(2 * PathSliceEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input slice_cell_t cell_i,
    input event_time_t event_time_i,
    input logic        event_par_i,

    input  logic                   lut_offset_en_i,
    input  logic                   lut_walk_en_i,
    input  logic                   lut_path_en_i,
    input  logic                   lut_we_i,
    input  logic                   lut_bank_i,
    input  logic [LocalIndexW-1:0] lut_index_i,
    input  logic [OffsetCodeW-1:0] lut_code_i,
    output logic [    OffsetW-1:0] offset_rdata_o,
    output logic [      WalkW-1:0] walk_rdata_o,
    output logic [    FlightW-1:0] path_rdata_o,
    output logic [            2:0] rdata_bad_o,

    input  servo_offset_req_t servo_req_i,
    output logic              servo_bad_o,

    input mem_init_t mem_init_i,

    input  logic [            2:0] scrub_read_i,
    input  logic [            2:0] scrub_write_i,
    input  logic                   scrub_drop_i,
    input  logic [OffsetAddrW-1:0] scrub_offset_addr_i,
    input  logic [  WalkAddrW-1:0] scrub_walk_addr_i,
    input  logic [  PathAddrW-1:0] scrub_path_addr_i,
    output logic [            2:0] scrub_held_o,

    input  logic                       report_en_i,
    output logic [2:0]                 report_corrected_o,
    output logic [2:0]                 report_uncorrectable_o,
    output logic [2:0]                 report_found_o,
    output logic [2:0][UpsetAddrW-1:0] report_addr_o,
    output logic                       tmr_err_o,

    output corr_cell_t corr_o,
    output logic       corr_mark_o
);

  `include "tsk_assert.svh"

  localparam int unsigned OffsetWords = 2 * OffsetSliceEntries;
  localparam int unsigned WalkWords = 2 * WalkEntries;
  localparam int unsigned PathWords = 2 * PathSliceEntries;
  localparam logic signed [TSumW-1:0] TMax = TSumW'((1 << (TCorrW - 1)) - 1);
  localparam logic signed [TSumW-1:0] TMin = -TSumW'(1 << (TCorrW - 1));

  // Stage 1: LUT reads, raw time less the event time
  logic valid1_q;
  logic lane_odd1_q;
  cell_rec_t rec1_q;
  logic bank1_q;
  logic obank1_q;
  logic mark1_q;
  zbin_t zbin1_q;
  logic seq_par1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= cell_i.valid;
  end

  always_ff @(posedge clk_i) begin
    lane_odd1_q <= cell_i.lane_odd;
    rec1_q <= cell_i.rec;
    bank1_q <= cell_i.bank;
    obank1_q <= cell_i.obank;
    mark1_q <= cell_i.mark;
    zbin1_q <= cell_i.zbin;
    seq_par1_q <= cell_i.seq_par;
  end

  // Memory initialization writes the zero code word where the table has the word
  logic init_offset;
  logic init_walk;
  logic init_path;

  assign init_offset = mem_init_i.valid && (32'(mem_init_i.addr) < OffsetWords);
  assign init_walk   = mem_init_i.valid && (32'(mem_init_i.addr) < WalkWords);
  assign init_path   = mem_init_i.valid && (32'(mem_init_i.addr) < PathWords);

  // Offset port: servo, LUT bus, initialization, scrubber, then the cell
  logic offset_req;
  logic offset_we;
  logic [OffsetAddrW-1:0] offset_addr;
  logic [OffsetCodeW-1:0] offset_wdata;
  logic [OffsetCodeW-1:0] offset_rcode;
  logic [OffsetCodeW-1:0] offset_held_code;
  logic [OffsetCodeW-1:0] servo_code;
  logic offset_write_back;

  tsk_secded_enc #(
      .DataW(OffsetW)
  ) u_servo_enc (
      .data_i(servo_req_i.wdata),
      .code_o(servo_code)
  );

  assign offset_write_back = scrub_write_i[0] && scrub_held_o[0];
  assign offset_req = valid1_q || lut_offset_en_i || servo_req_i.en || init_offset
      || scrub_read_i[0] || offset_write_back;

  always_comb begin
    if (servo_req_i.en) begin
      offset_we = servo_req_i.we;
      offset_addr = {servo_req_i.bank, servo_req_i.channel};
      offset_wdata = servo_code;
    end else if (lut_offset_en_i) begin
      offset_we = lut_we_i;
      offset_addr = {lut_bank_i, lut_index_i[OffsetAddrW-2:0]};
      offset_wdata = lut_code_i;
    end else if (init_offset) begin
      offset_we = 1'b1;
      offset_addr = mem_init_i.addr[OffsetAddrW-1:0];
      offset_wdata = '0;
    end else if (scrub_read_i[0] || offset_write_back) begin
      offset_we = offset_write_back;
      offset_addr = scrub_offset_addr_i;
      offset_wdata = offset_held_code;
    end else begin
      offset_we = 1'b0;
      offset_addr = {obank1_q, lane_odd1_q, rec1_q.tower, rec1_q.depth};
      offset_wdata = offset_held_code;
    end
  end

  // Walk port: LUT bus, initialization, scrubber, then the cell
  logic walk_req;
  logic walk_we;
  logic [WalkAddrW-1:0] walk_addr;
  logic [WalkCodeW-1:0] walk_wdata;
  logic [WalkCodeW-1:0] walk_rcode;
  logic [WalkCodeW-1:0] walk_held_code;
  logic walk_write_back;

  assign walk_write_back = scrub_write_i[1] && scrub_held_o[1];
  assign walk_req = valid1_q || lut_walk_en_i || init_walk || scrub_read_i[1] || walk_write_back;

  always_comb begin
    if (lut_walk_en_i) begin
      walk_we = lut_we_i;
      walk_addr = {lut_bank_i, lut_index_i[WalkAddrW-2:0]};
      walk_wdata = lut_code_i[WalkCodeW-1:0];
    end else if (init_walk) begin
      walk_we = 1'b1;
      walk_addr = mem_init_i.addr[WalkAddrW-1:0];
      walk_wdata = '0;
    end else if (scrub_read_i[1] || walk_write_back) begin
      walk_we = walk_write_back;
      walk_addr = scrub_walk_addr_i;
      walk_wdata = walk_held_code;
    end else begin
      walk_we = 1'b0;
      walk_addr = {bank1_q, rec1_q.energy[CellEW-1:2]};
      walk_wdata = walk_held_code;
    end
  end

  // Path port: LUT bus, initialization, scrubber, then the cell
  logic path_req;
  logic path_we;
  logic [PathAddrW-1:0] path_addr;
  logic [FlightCodeW-1:0] path_wdata;
  logic [FlightCodeW-1:0] path_rcode;
  logic [FlightCodeW-1:0] path_held_code;
  logic path_write_back;

  assign path_write_back = scrub_write_i[2] && scrub_held_o[2];
  assign path_req = valid1_q || lut_path_en_i || init_path || scrub_read_i[2] || path_write_back;

  always_comb begin
    if (lut_path_en_i) begin
      path_we = lut_we_i;
      path_addr = {lut_bank_i, lut_index_i[PathAddrW-2:0]};
      path_wdata = lut_code_i[FlightCodeW-1:0];
    end else if (init_path) begin
      path_we = 1'b1;
      path_addr = mem_init_i.addr[PathAddrW-1:0];
      path_wdata = '0;
    end else if (scrub_read_i[2] || path_write_back) begin
      path_we = path_write_back;
      path_addr = scrub_path_addr_i;
      path_wdata = path_held_code;
    end else begin
      path_we = 1'b0;
      path_addr = {bank1_q, rec1_q.tower[TowerIdxW-1:2], rec1_q.depth, zbin1_q};
      path_wdata = path_held_code;
    end
  end

  tsk_ram_sp #(
      .Words(OffsetWords),
      .Width(OffsetCodeW)
  ) u_offset (
      .clk_i  (clk_i),
      .req_i  (offset_req),
      .we_i   (offset_we),
      .addr_i (offset_addr),
      .wdata_i(offset_wdata),
      .rdata_o(offset_rcode)
  );

  tsk_ram_sp #(
      .Words(WalkWords),
      .Width(WalkCodeW)
  ) u_walk (
      .clk_i  (clk_i),
      .req_i  (walk_req),
      .we_i   (walk_we),
      .addr_i (walk_addr),
      .wdata_i(walk_wdata),
      .rdata_o(walk_rcode)
  );

  tsk_ram_sp #(
      .Words(PathWords),
      .Width(FlightCodeW)
  ) u_path (
      .clk_i  (clk_i),
      .req_i  (path_req),
      .we_i   (path_we),
      .addr_i (path_addr),
      .wdata_i(path_wdata),
      .rdata_o(path_rcode)
  );

  // Decode registers and write-backs
  logic [OffsetW-1:0] offset3;
  logic [WalkW-1:0] walk3;
  logic [FlightW-1:0] flight3;
  logic [2:0] single3;
  logic [2:0] double3;
  logic [2:0] scrubbed3;
  logic [OffsetAddrW-1:0] offset_addr3;
  logic [WalkAddrW-1:0] walk_addr3;
  logic [PathAddrW-1:0] path_addr3;
  logic [2:0] held_err;

  // The direct decode is left to the slices that have the slack for it
  logic [OffsetW-1:0] unused_offset_dec;
  logic [WalkW-1:0] unused_walk_dec;
  logic [FlightW-1:0] unused_path_dec;
  logic [2:0] unused_double_dec;

  tsk_scrub_copy #(
      .DataW(OffsetW),
      .Words(OffsetWords)
  ) u_offset_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (offset_req),
      .we_i         (offset_we),
      .addr_i       (offset_addr),
      .scrub_read_i (scrub_read_i[0]),
      .scrub_write_i(offset_write_back),
      .rdata_i      (offset_rcode),
      .scrub_addr_i (scrub_offset_addr_i),
      .drop_i       (scrub_drop_i),
      .held_o       (scrub_held_o[0]),
      .held_code_o  (offset_held_code),
      .dec_data_o   (unused_offset_dec),
      .dec_double_o (unused_double_dec[0]),
      .data_o       (offset3),
      .single_o     (single3[0]),
      .double_o     (double3[0]),
      .addr_o       (offset_addr3),
      .scrubbed_o   (scrubbed3[0]),
      .tmr_err_o    (held_err[0])
  );

  tsk_scrub_copy #(
      .DataW(WalkW),
      .Words(WalkWords)
  ) u_walk_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (walk_req),
      .we_i         (walk_we),
      .addr_i       (walk_addr),
      .scrub_read_i (scrub_read_i[1]),
      .scrub_write_i(walk_write_back),
      .rdata_i      (walk_rcode),
      .scrub_addr_i (scrub_walk_addr_i),
      .drop_i       (scrub_drop_i),
      .held_o       (scrub_held_o[1]),
      .held_code_o  (walk_held_code),
      .dec_data_o   (unused_walk_dec),
      .dec_double_o (unused_double_dec[1]),
      .data_o       (walk3),
      .single_o     (single3[1]),
      .double_o     (double3[1]),
      .addr_o       (walk_addr3),
      .scrubbed_o   (scrubbed3[1]),
      .tmr_err_o    (held_err[1])
  );

  tsk_scrub_copy #(
      .DataW(FlightW),
      .Words(PathWords)
  ) u_path_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (path_req),
      .we_i         (path_we),
      .addr_i       (path_addr),
      .scrub_read_i (scrub_read_i[2]),
      .scrub_write_i(path_write_back),
      .rdata_i      (path_rcode),
      .scrub_addr_i (scrub_path_addr_i),
      .drop_i       (scrub_drop_i),
      .held_o       (scrub_held_o[2]),
      .held_code_o  (path_held_code),
      .dec_data_o   (unused_path_dec),
      .dec_double_o (unused_double_dec[2]),
      .data_o       (flight3),
      .single_o     (single3[2]),
      .double_o     (double3[2]),
      .addr_o       (path_addr3),
      .scrubbed_o   (scrubbed3[2]),
      .tmr_err_o    (held_err[2])
  );

  logic unused_dec;

  assign unused_dec = ^{unused_offset_dec, unused_walk_dec, unused_path_dec, unused_double_dec};
  assign tmr_err_o = |held_err;

  assign offset_rdata_o = offset3;
  assign walk_rdata_o = walk3;
  assign path_rdata_o = flight3;
  assign rdata_bad_o = double3;

  // Readers of each RAM, kept until the decode register
  logic [2:0] lut_read;
  logic servo_read;
  logic [2:0] lut_read2_q;
  logic [2:0] lut_read3_q;
  logic servo_read2_q;
  logic servo_read3_q;

  assign lut_read   = {lut_path_en_i, lut_walk_en_i, lut_offset_en_i} & {3{!lut_we_i}};
  assign servo_read = servo_req_i.en && !servo_req_i.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_read2_q   <= '0;
      lut_read3_q   <= '0;
      servo_read2_q <= 1'b0;
      servo_read3_q <= 1'b0;
    end else begin
      lut_read2_q   <= lut_read;
      lut_read3_q   <= lut_read2_q;
      servo_read2_q <= servo_read;
      servo_read3_q <= servo_read2_q;
    end
  end

  assign servo_bad_o = servo_read3_q && double3[0];

  // Every partial sum lies between -79,867 and 75,775, so the 18 bits never wrap
  logic signed [TSumW-1:0] base1;

  assign base1 = $signed(TSumW'(rec1_q.time_raw)) - TSumW'(event_time_i);

  // Stage 2: RAM read data
  logic valid2_q;
  logic lane_odd2_q;
  logic [TowerIdxW-1:0] tower2_q;
  logic [DepthW-1:0] depth2_q;
  logic [CellEW-1:0] energy2_q;
  logic sat2_q;
  logic bank2_q;
  logic mark2_q;
  logic seq_par2_q;
  logic signed [TSumW-1:0] base2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid2_q <= 1'b0;
    else valid2_q <= valid1_q;
  end

  always_ff @(posedge clk_i) begin
    lane_odd2_q <= lane_odd1_q;
    tower2_q <= rec1_q.tower;
    depth2_q <= rec1_q.depth;
    energy2_q <= rec1_q.energy;
    sat2_q <= rec1_q.sat;
    bank2_q <= bank1_q;
    mark2_q <= mark1_q;
    seq_par2_q <= seq_par1_q;
    base2_q <= base1;
  end

  // Stage 3: decoded words, offset and walk
  logic valid3_q;
  logic lane_odd3_q;
  logic [TowerIdxW-1:0] tower3_q;
  logic [DepthW-1:0] depth3_q;
  logic [CellEW-1:0] energy3_q;
  logic sat3_q;
  logic bank3_q;
  logic mark3_q;
  logic seq_par3_q;
  logic signed [TSumW-1:0] base3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid3_q <= 1'b0;
    else valid3_q <= valid2_q;
  end

  always_ff @(posedge clk_i) begin
    lane_odd3_q <= lane_odd2_q;
    tower3_q <= tower2_q;
    depth3_q <= depth2_q;
    energy3_q <= energy2_q;
    sat3_q <= sat2_q;
    bank3_q <= bank2_q;
    mark3_q <= mark2_q;
    seq_par3_q <= seq_par2_q;
    base3_q <= base2_q;
  end

  // A cell with its saturation bit set uses no word
  logic used3;
  logic bad3;
  logic signed [TSumW-1:0] part3;

  assign used3 = valid3_q && !sat3_q;
  assign bad3  = used3 && (|double3);
  assign part3 = base3_q - TSumW'($signed(offset3)) - TSumW'($signed(walk3));

  // Reports of the reads decoded in this cycle
  always_comb begin
    for (int unsigned t = 0; t < 3; t++) begin
      report_corrected_o[t] = report_en_i && single3[t] && lut_read3_q[t];
      report_uncorrectable_o[t] = report_en_i && double3[t]
          && (used3 || lut_read3_q[t] || (t == 0 && servo_read3_q));
      report_found_o[t] = report_en_i && double3[t]
          && (used3 || lut_read3_q[t] || (t == 0 && servo_read3_q) || scrubbed3[t]);
    end
  end

  assign report_addr_o[0] = UpsetAddrW'(offset_addr3);
  assign report_addr_o[1] = UpsetAddrW'(walk_addr3);
  assign report_addr_o[2] = UpsetAddrW'(path_addr3);

  // Stage 4: path length and saturation
  logic valid4_q;
  logic lane_odd4_q;
  logic [TowerIdxW-1:0] tower4_q;
  logic [DepthW-1:0] depth4_q;
  logic [CellEW-1:0] energy4_q;
  logic sat4_q;
  logic upset4_q;
  logic bank4_q;
  logic mark4_q;
  logic seq_par4_q;
  logic signed [TSumW-1:0] part4_q;
  logic [FlightW-1:0] flight4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid4_q <= 1'b0;
    else valid4_q <= valid3_q;
  end

  always_ff @(posedge clk_i) begin
    lane_odd4_q <= lane_odd3_q;
    tower4_q <= tower3_q;
    depth4_q <= depth3_q;
    energy4_q <= energy3_q;
    sat4_q <= sat3_q || bad3;
    upset4_q <= bad3 && report_en_i;
    bank4_q <= bank3_q;
    mark4_q <= mark3_q;
    seq_par4_q <= seq_par3_q;
    part4_q <= part3;
    flight4_q <= flight3;
  end

  logic signed [TSumW-1:0] time_sum;
  tcorr_t time_sat;

  assign time_sum = part4_q - $signed(TSumW'(flight4_q));

  always_comb begin
    if (time_sum > TMax) time_sat = TMax[TCorrW-1:0];
    else if (time_sum < TMin) time_sat = TMin[TCorrW-1:0];
    else time_sat = time_sum[TCorrW-1:0];
  end

  // Output register
  logic valid5_q;
  logic lane_odd5_q;
  logic [TowerIdxW-1:0] tower5_q;
  logic [DepthW-1:0] depth5_q;
  logic [CellEW-1:0] energy5_q;
  logic sat5_q;
  logic upset5_q;
  tcorr_t time5_q;
  logic bank5_q;
  logic mark5_q;
  logic seq_par5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid5_q <= 1'b0;
    else valid5_q <= valid4_q;
  end

  always_ff @(posedge clk_i) begin
    lane_odd5_q <= lane_odd4_q;
    tower5_q <= tower4_q;
    depth5_q <= depth4_q;
    energy5_q <= energy4_q;
    sat5_q <= sat4_q;
    upset5_q <= upset4_q;
    time5_q <= time_sat;
    bank5_q <= bank4_q;
    mark5_q <= mark4_q;
    seq_par5_q <= seq_par4_q;
  end

  assign corr_o = '{
          valid: valid5_q,
          lane_odd: lane_odd5_q,
          tower: tower5_q,
          depth: depth5_q,
          energy: energy5_q,
          sat: sat5_q,
          tcorr: time5_q,
          bank: bank5_q,
          seq_par: seq_par5_q,
          upset: upset5_q
      };

  assign corr_mark_o = mark5_q;

  // The event time in force belongs to the cell's crossing
  `TSK_ASSERT(a_event_crossing, valid1_q |-> event_par_i == seq_par1_q)

  // The bus agent only takes a RAM whose datapath read is idle
  `TSK_ASSERT_NEVER(a_lut_collision,
                    valid1_q && (lut_offset_en_i || lut_walk_en_i || lut_path_en_i))

  // The servo takes the offset RAM only in a cycle of its own
  `TSK_ASSERT_NEVER(a_servo_datapath, servo_req_i.en && valid1_q)
  `TSK_ASSERT_NEVER(a_servo_lut, servo_req_i.en && lut_offset_en_i)
  `TSK_ASSERT_KNOWN(a_servo_en_known, servo_req_i.en)
  `TSK_COVER(c_servo_read, servo_req_i.en && !servo_req_i.we)
  `TSK_COVER(c_servo_write, servo_req_i.en && servo_req_i.we)

  // Memory initialization runs alone, and the scrubber keeps to cycles nobody else uses
  `TSK_ASSERT_NEVER(
      a_init_alone,
      mem_init_i.valid && (valid1_q || lut_offset_en_i || lut_walk_en_i || lut_path_en_i || servo_req_i.en))
  `TSK_ASSERT_NEVER(
      a_scrub_offset_alone,
      (scrub_read_i[0] || scrub_write_i[0]) && (valid1_q || lut_offset_en_i || servo_req_i.en || init_offset))
  `TSK_ASSERT_NEVER(
      a_scrub_walk_alone,
      (scrub_read_i[1] || scrub_write_i[1]) && (valid1_q || lut_walk_en_i || init_walk))
  `TSK_ASSERT_NEVER(
      a_scrub_path_alone,
      (scrub_read_i[2] || scrub_write_i[2]) && (valid1_q || lut_path_en_i || init_path))
  `TSK_ASSERT_NEVER(a_scrub_read_write, |(scrub_read_i & scrub_write_i))

  // A cell on an uncorrectable word leaves saturated
  `TSK_ASSERT(a_bad_saturated, valid3_q && bad3 |=> sat4_q)
  `TSK_COVER(c_bad_cell, bad3)
  `TSK_COVER(c_bad_unused, valid3_q && sat3_q && (|double3))
  `TSK_COVER(c_servo_bad, servo_read3_q && double3[0])

  // Saturation at both ends, never a wrap
  `TSK_ASSERT(a_sat_high, valid4_q && (time_sum > TMax) |-> time_sat == tcorr_t'(TMax))
  `TSK_ASSERT(a_sat_low, valid4_q && (time_sum < TMin) |-> time_sat == tcorr_t'(TMin))
  `TSK_ASSERT(a_sat_pass,
              valid4_q && (time_sum <= TMax) && (time_sum >= TMin) |-> TSumW'(time_sat) == time_sum)
  `TSK_COVER(c_sat_high, valid4_q && (time_sum > TMax))
  `TSK_COVER(c_sat_low, valid4_q && (time_sum < TMin))

endmodule
