// LUT bus agent for the offset, walk and path tables of the slices
//
// A request is served in a cycle where none of the slices it touches has a datapath read,
// which busy_i announces one cycle ahead. Writes go to every slice holding the entry, twice
// for both banks, as the code word of the field. Reads come from one copy, decoded in the
// slice's register, so the ack follows the last access by three cycles. A read of an
// uncorrectable word answers with err and zero data.
module tsk_tcorr_lut
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WalkEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  lut_req_t                 req_i,
    output lut_rsp_t                 rsp_o,
    input  logic     [NumSlices-1:0] busy_i,

    output logic [  NumSlices-1:0] offset_en_o,
    output logic [  NumSlices-1:0] walk_en_o,
    output logic [  NumSlices-1:0] path_en_o,
    output logic                   we_o,
    output logic                   bank_o,
    output logic [LocalIndexW-1:0] index_o,
    output logic [OffsetCodeW-1:0] code_o,

    input logic [NumSlices-1:0][OffsetW-1:0] offset_rdata_i,
    input logic [NumSlices-1:0][  WalkW-1:0] walk_rdata_i,
    input logic [NumSlices-1:0][FlightW-1:0] path_rdata_i,
    input logic [NumSlices-1:0][        2:0] rdata_bad_i
);

  `include "tsk_assert.svh"

  localparam int unsigned SlicesPerRow = LaneBlockCols / 2;
  localparam int unsigned OffsetSliceLsb = $clog2(OffsetSliceEntries);
  localparam int unsigned PathSliceLsb = $clog2(PathSliceEntries);
  localparam int unsigned MaxWait = 32;

  // Slices holding the entry
  logic own_id;
  logic [NumSlices-1:0] write_mask;
  logic [NumSlices-1:0] read_mask;
  logic offset_hit;
  logic walk_hit;
  logic path_hit;

  assign own_id = req_i.id inside {LutOffset, LutWalk, LutPath};
  assign offset_hit = (req_i.id == LutOffset) && (32'(req_i.index) < OffsetEntries);
  assign walk_hit = (req_i.id == LutWalk) && (32'(req_i.index) < WalkEntries);
  assign path_hit = (req_i.id == LutPath) && (32'(req_i.index) < PathEntries);

  for (genvar s = 0; s < NumSlices; s++) begin : g_mask
    localparam int unsigned BlockRow = s / SlicesPerRow;
    localparam bit FirstOfRow = (s % SlicesPerRow) == 0;

    logic offset_slice;
    logic path_slice;

    assign offset_slice = 32'(req_i.index >> OffsetSliceLsb) == s;
    assign path_slice = 32'(req_i.index >> PathSliceLsb) == BlockRow;

    assign write_mask[s] = (offset_hit && offset_slice) || walk_hit || (path_hit && path_slice);
    assign read_mask[s] = (offset_hit && offset_slice) || (walk_hit && (s == 0))
        || (path_hit && path_slice && FirstOfRow);
  end

  // Access decision, one cycle ahead of the RAM cycle
  logic served_q;
  logic second_q;
  logic pending;
  logic both;
  logic last;
  logic go;
  logic [NumSlices-1:0] target;

  assign pending = req_i.valid && own_id && !served_q;
  assign both = req_i.write && (req_i.bank == BankSelBoth);
  assign last = !both || second_q;
  assign target = req_i.write ? write_mask : read_mask;
  assign go = pending && !(|(target & busy_i));

  logic go_q;
  logic last_q;
  logic done_q;
  logic decoded_q;
  lut_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= 1'b0;
      second_q <= 1'b0;
      go_q <= 1'b0;
      last_q <= 1'b0;
      done_q <= 1'b0;
      decoded_q <= 1'b0;
    end else begin
      go_q <= go;
      last_q <= last;
      done_q <= go_q && last_q;
      decoded_q <= done_q;
      if (go) second_q <= !last;
      if (go && last) served_q <= 1'b1;
      else if (rsp_q.ack) served_q <= 1'b0;
    end
  end

  lut_id_e id_q;
  logic [NumSlices-1:0] mask_q;
  logic we_q;
  logic bank_q;
  logic [LocalIndexW-1:0] index_q;
  logic [OffsetCodeW-1:0] code_q;
  logic [OffsetCodeW-1:0] offset_code;
  logic [WalkCodeW-1:0] walk_code;

  // Walk and path fields share the width, so one encoder serves both
  tsk_secded_enc #(
      .DataW(OffsetW)
  ) u_offset_enc (
      .data_i(req_i.wdata[OffsetW-1:0]),
      .code_o(offset_code)
  );

  tsk_secded_enc #(
      .DataW(WalkW)
  ) u_walk_enc (
      .data_i(req_i.wdata[WalkW-1:0]),
      .code_o(walk_code)
  );

  `TSK_ASSERT_ELAB(a_path_width, FlightW == WalkW)

  always_ff @(posedge clk_i) begin
    if (go) begin
      id_q <= req_i.id;
      mask_q <= target;
      we_q <= req_i.write;
      bank_q <= second_q || (req_i.bank == BankSel1);
      index_q <= req_i.index[LocalIndexW-1:0];
      code_q <= (req_i.id == LutOffset) ? offset_code : OffsetCodeW'(walk_code);
    end
  end

  assign offset_en_o = (go_q && (id_q == LutOffset)) ? mask_q : '0;
  assign walk_en_o = (go_q && (id_q == LutWalk)) ? mask_q : '0;
  assign path_en_o = (go_q && (id_q == LutPath)) ? mask_q : '0;
  assign we_o = we_q;
  assign bank_o = bank_q;
  assign index_o = index_q;
  assign code_o = code_q;

  // Read data of the one slice read, zero-extended
  logic [31:0] rdata;
  logic bad;

  always_comb begin
    rdata = '0;
    bad   = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (mask_q[s]) begin
        case (id_q)
          LutOffset: begin
            rdata |= 32'(offset_rdata_i[s]);
            bad |= rdata_bad_i[s][0];
          end
          LutWalk: begin
            rdata |= 32'(walk_rdata_i[s]);
            bad |= rdata_bad_i[s][1];
          end
          default: begin
            rdata |= 32'(path_rdata_i[s]);
            bad |= rdata_bad_i[s][2];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack   <= decoded_q;
      rsp_q.err   <= decoded_q && !we_q && bad;
      rsp_q.rdata <= (decoded_q && !we_q && !bad) ? rdata : '0;
    end
  end

  assign rsp_o = rsp_q;

  `TSK_ASSERT(a_req_held, req_i.valid && own_id && !rsp_q.ack |=> req_i.valid && $stable(req_i))
  `TSK_ASSERT(a_req_drop, rsp_q.ack |=> !req_i.valid)
  `TSK_ASSERT(a_ack_own, rsp_q.ack |-> req_i.valid && own_id)
  `TSK_ASSERT(a_ack_pulse, rsp_q.ack |=> !rsp_q.ack)
  `TSK_ASSERT(a_ack_time, req_i.valid && own_id |-> ##[0:MaxWait] rsp_q.ack)
  `TSK_ASSERT(a_read_one, go_q && !we_q |-> $onehot0(mask_q))
  `TSK_ASSERT(a_read_held, go_q && !we_q |=> ##1 $stable(mask_q) && $stable(id_q))
  `TSK_COVER(c_read_bad, rsp_q.err)
  `TSK_ASSERT(a_bank_legal,
              req_i.valid && own_id |-> req_i.bank inside {BankSel0, BankSel1, BankSelBoth})

endmodule
