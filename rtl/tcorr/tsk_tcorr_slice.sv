// Time correction of one lane pair
//
// Each cycle one cell reads its channel offset, walk and path length from the slice's own
// LUT copies and subtracts them and its crossing's event time. The offset is read at the
// cell's offset bank and the other two tables at its configuration bank. The sum is saturated
// once to 13 bits at the end. The LUT bus and the calibration servo get the RAMs only in
// cycles where the cell is invalid. Four cycles from cell_i to corr_o.
module tsk_tcorr_slice
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WalkEntries)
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
    input  logic [    OffsetW-1:0] lut_wdata_i,
    output logic [    OffsetW-1:0] offset_rdata_o,
    output logic [      WalkW-1:0] walk_rdata_o,
    output logic [    FlightW-1:0] path_rdata_o,

    input servo_offset_req_t servo_req_i,

    output corr_cell_t corr_o,
    output logic       corr_mark_o
);

  `include "tsk_assert.svh"

  localparam int unsigned OffsetWords = 2 * OffsetSliceEntries;
  localparam int unsigned WalkWords = 2 * WalkEntries;
  localparam int unsigned PathWords = 2 * PathSliceEntries;
  localparam int unsigned OffsetAddrW = $clog2(OffsetWords);
  localparam int unsigned WalkAddrW = $clog2(WalkWords);
  localparam int unsigned PathAddrW = $clog2(PathWords);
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

  logic [OffsetAddrW-1:0] offset_addr;
  logic [WalkAddrW-1:0] walk_addr;
  logic [PathAddrW-1:0] path_addr;
  logic [OffsetW-1:0] offset_rdata;
  logic [WalkW-1:0] walk_rdata;
  logic [FlightW-1:0] path_rdata;

  logic offset_req;
  logic offset_we;
  logic [OffsetW-1:0] offset_wdata;

  always_comb begin
    if (servo_req_i.en) offset_addr = {servo_req_i.bank, servo_req_i.channel};
    else if (lut_offset_en_i) offset_addr = {lut_bank_i, lut_index_i[OffsetAddrW-2:0]};
    else offset_addr = {obank1_q, lane_odd1_q, rec1_q.tower, rec1_q.depth};
  end

  assign offset_req = valid1_q || lut_offset_en_i || servo_req_i.en;
  assign offset_we = servo_req_i.en ? servo_req_i.we : lut_offset_en_i && lut_we_i;
  assign offset_wdata = servo_req_i.en ? servo_req_i.wdata : lut_wdata_i;
  assign walk_addr = lut_walk_en_i ? {lut_bank_i, lut_index_i[WalkAddrW-2:0]}
                                   : {bank1_q, rec1_q.energy[CellEW-1:2]};
  assign path_addr = lut_path_en_i ? {lut_bank_i, lut_index_i[PathAddrW-2:0]}
                                   : {bank1_q, rec1_q.tower[TowerIdxW-1:2], rec1_q.depth, zbin1_q};

  tsk_ram_sp #(
      .Words(OffsetWords),
      .Width(OffsetW)
  ) u_offset (
      .clk_i  (clk_i),
      .req_i  (offset_req),
      .we_i   (offset_we),
      .addr_i (offset_addr),
      .wdata_i(offset_wdata),
      .rdata_o(offset_rdata)
  );

  tsk_ram_sp #(
      .Words(WalkWords),
      .Width(WalkW)
  ) u_walk (
      .clk_i  (clk_i),
      .req_i  (valid1_q || lut_walk_en_i),
      .we_i   (lut_walk_en_i && lut_we_i),
      .addr_i (walk_addr),
      .wdata_i(lut_wdata_i[WalkW-1:0]),
      .rdata_o(walk_rdata)
  );

  tsk_ram_sp #(
      .Words(PathWords),
      .Width(FlightW)
  ) u_path (
      .clk_i  (clk_i),
      .req_i  (valid1_q || lut_path_en_i),
      .we_i   (lut_path_en_i && lut_we_i),
      .addr_i (path_addr),
      .wdata_i(lut_wdata_i[FlightW-1:0]),
      .rdata_o(path_rdata)
  );

  assign offset_rdata_o = offset_rdata;
  assign walk_rdata_o   = walk_rdata;
  assign path_rdata_o   = path_rdata;

  // Every partial sum lies between -79,867 and 75,775, so the 18 bits never wrap
  logic signed [TSumW-1:0] base1;

  assign base1 = $signed(TSumW'(rec1_q.time_raw)) - TSumW'(event_time_i);

  // Stage 2: offset and walk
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

  logic signed [TSumW-1:0] part2;

  assign part2 = base2_q - TSumW'($signed(offset_rdata)) - TSumW'($signed(walk_rdata));

  // Stage 3: path length and saturation
  logic valid3_q;
  logic lane_odd3_q;
  logic [TowerIdxW-1:0] tower3_q;
  logic [DepthW-1:0] depth3_q;
  logic [CellEW-1:0] energy3_q;
  logic sat3_q;
  logic bank3_q;
  logic mark3_q;
  logic seq_par3_q;
  logic signed [TSumW-1:0] part3_q;
  logic [FlightW-1:0] flight3_q;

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
    part3_q <= part2;
    flight3_q <= path_rdata;
  end

  logic signed [TSumW-1:0] time_sum;
  tcorr_t time_sat;

  assign time_sum = part3_q - $signed(TSumW'(flight3_q));

  always_comb begin
    if (time_sum > TMax) time_sat = TMax[TCorrW-1:0];
    else if (time_sum < TMin) time_sat = TMin[TCorrW-1:0];
    else time_sat = time_sum[TCorrW-1:0];
  end

  // Output register
  logic valid4_q;
  logic lane_odd4_q;
  logic [TowerIdxW-1:0] tower4_q;
  logic [DepthW-1:0] depth4_q;
  logic [CellEW-1:0] energy4_q;
  logic sat4_q;
  tcorr_t time4_q;
  logic bank4_q;
  logic mark4_q;
  logic seq_par4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid4_q <= 1'b0;
    else valid4_q <= valid3_q;
  end

  always_ff @(posedge clk_i) begin
    lane_odd4_q <= lane_odd3_q;
    tower4_q <= tower3_q;
    depth4_q <= depth3_q;
    energy4_q <= energy3_q;
    sat4_q <= sat3_q;
    time4_q <= time_sat;
    bank4_q <= bank3_q;
    mark4_q <= mark3_q;
    seq_par4_q <= seq_par3_q;
  end

  assign corr_o = '{
          valid: valid4_q,
          lane_odd: lane_odd4_q,
          tower: tower4_q,
          depth: depth4_q,
          energy: energy4_q,
          sat: sat4_q,
          tcorr: time4_q,
          bank: bank4_q,
          seq_par: seq_par4_q,
          upset: 1'b0
      };

  assign corr_mark_o = mark4_q;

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

  // Saturation at both ends, never a wrap
  `TSK_ASSERT(a_sat_high, valid3_q && (time_sum > TMax) |-> time_sat == tcorr_t'(TMax))
  `TSK_ASSERT(a_sat_low, valid3_q && (time_sum < TMin) |-> time_sat == tcorr_t'(TMin))
  `TSK_ASSERT(a_sat_pass,
              valid3_q && (time_sum <= TMax) && (time_sum >= TMin) |-> TSumW'(time_sat) == time_sum)
  `TSK_COVER(c_sat_high, valid3_q && (time_sum > TMax))
  `TSK_COVER(c_sat_low, valid3_q && (time_sum < TMin))

endmodule
