// Halo exchange geometry: which lane each out-stream carries and where each halo lane looks
package tsk_xchg_pkg;
  import tsk_pkg::*;

  localparam int unsigned DiagStreams = NumXchgStreams - 4 * SideStreams;

  // A lane word with its flags, the data counting only while valid
  localparam int unsigned WordW = 34;

  function automatic logic [WordW-1:0] word_of(input logic valid, input logic sof,
                                               input logic [31:0] data);
    return valid ? {1'b1, sof, data} : '0;
  endfunction

  // Source of one lane: an in-stream, or the link when take is low. The option bit that is set
  // names the candidate taken, so the select needs no variable index.
  localparam int unsigned NumOptions = 3;

  typedef struct packed {
    logic take;
    logic [NumOptions-1:0] option;
  } lane_source_t;

  function automatic int unsigned stream_dir(input int unsigned stream);
    return stream < 4 * SideStreams ? stream / SideStreams : stream - 4 * SideStreams + 4;
  endfunction

  // Lane of our own that an out-stream forwards
  function automatic int unsigned out_stream_lane(input int unsigned stream);
    int unsigned k;
    int unsigned dir;
    k   = stream % SideStreams;
    dir = stream_dir(stream);
    case (dir)
      int'(DirPhiLo): return LaneBlockCols * k + 1;
      int'(DirPhiHi): return LaneBlockCols * k + LaneBlockCols - 2;
      int'(DirEtaLo): return LaneBlockCols + k;
      int'(DirEtaHi): return LaneBlockCols * (LaneBlockRows - 2) + k;
      int'(DirEtaLoPhiLo): return LaneBlockCols + 1;
      int'(DirEtaLoPhiHi): return 2 * LaneBlockCols - 2;
      int'(DirEtaHiPhiLo): return LaneBlockCols * (LaneBlockRows - 2) + 1;
      default: return LaneBlockCols * (LaneBlockRows - 1) - 2;
    endcase
  endfunction

  // Side streams of a halo lane, and the diagonal stream of a corner
  function automatic int unsigned phi_stream(input int unsigned lane);
    int unsigned row;
    row = lane / LaneBlockCols;
    return lane % LaneBlockCols == 0 ? row : SideStreams + row;
  endfunction

  function automatic int unsigned eta_stream(input int unsigned lane);
    int unsigned col;
    col = lane % LaneBlockCols;
    return lane / LaneBlockCols == 0 ? 2 * SideStreams + col : 3 * SideStreams + col;
  endfunction

  function automatic int unsigned diag_stream(input int unsigned lane);
    int unsigned high_eta;
    int unsigned high_phi;
    high_eta = lane / LaneBlockCols == 0 ? 0 : 1;
    high_phi = lane % LaneBlockCols == 0 ? 0 : 1;
    return 4 * SideStreams + 2 * high_eta + high_phi;
  endfunction

  function automatic logic phi_edge(input int unsigned lane);
    return lane % LaneBlockCols == 0 || lane % LaneBlockCols == LaneBlockCols - 1;
  endfunction

  function automatic logic eta_edge(input int unsigned lane);
    return lane / LaneBlockCols == 0 || lane / LaneBlockCols == LaneBlockRows - 1;
  endfunction

  // Candidate sources of a lane in the order it tries them: diagonal, phi side, eta side
  function automatic logic has_option(input int unsigned lane, input int unsigned option);
    case (option)
      0: return phi_edge(lane) && eta_edge(lane);
      1: return phi_edge(lane);
      default: return eta_edge(lane);
    endcase
  endfunction

  function automatic int unsigned option_stream(input int unsigned lane, input int unsigned option);
    case (option)
      0: return diag_stream(lane);
      1: return phi_stream(lane);
      default: return eta_stream(lane);
    endcase
  endfunction

  // A corner tries the diagonal, then its phi side, then its eta side
  function automatic lane_source_t lane_source(input int unsigned lane, input halo_src_t src);
    lane_source_t source;
    source = '0;
    for (int unsigned option = NumOptions; option > 0; option--) begin
      if (has_option(lane, option - 1) && src[stream_dir(option_stream(lane, option-1))]) begin
        source.take   = 1'b1;
        source.option = NumOptions'(1) << (option - 1);
      end
    end
    return source;
  endfunction

endpackage
