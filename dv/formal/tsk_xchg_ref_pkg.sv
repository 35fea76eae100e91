// Halo exchange tables of the interface specification, for the proof wrapper and its twin
package tsk_xchg_ref_pkg;

  // A lane that takes no stream reads its link
  localparam int unsigned NoStream = 31;

  // A word is compared in full, also while valid is low
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic [31:0] data;
  } port_word_t;

  // Streams run φ−, φ+, η−, η+ with six each, then η−φ−, η−φ+, η+φ−, η+φ+
  function automatic int unsigned ref_direction(input int unsigned stream);
    return stream < 24 ? stream / 6 : stream - 20;
  endfunction

  function automatic int unsigned ref_out_lane(input int unsigned stream);
    int unsigned k;
    int unsigned direction;
    k = stream % 6;
    direction = ref_direction(stream);
    case (direction)
      0: return 6 * k + 1;
      1: return 6 * k + 4;
      2: return 6 + k;
      3: return 24 + k;
      4: return 7;
      5: return 10;
      6: return 25;
      default: return 28;
    endcase
  endfunction

  // Sources a lane tries in order: a corner's diagonal, φ side and η side, a side lane's one
  function automatic int unsigned ref_candidate(input int unsigned lane, input int unsigned order);
    case (lane)
      0: return order == 0 ? 24 : order == 1 ? 0 : 12;
      5: return order == 0 ? 25 : order == 1 ? 6 : 17;
      30: return order == 0 ? 26 : order == 1 ? 5 : 18;
      35: return order == 0 ? 27 : order == 1 ? 11 : 23;
      default: ;
    endcase
    if (order != 0) return NoStream;
    if (lane % 6 == 0) return lane / 6;
    if (lane % 6 == 5) return 6 + lane / 6;
    if (lane < 6) return 12 + lane;
    if (lane >= 30) return 18 + lane - 30;
    return NoStream;
  endfunction

  function automatic int unsigned ref_source(input int unsigned lane,
                                             input tsk_pkg::halo_src_t strap);
    int unsigned stream;
    for (int unsigned order = 0; order < 3; order++) begin
      stream = ref_candidate(lane, order);
      if (stream != NoStream && strap[ref_direction(stream)]) return stream;
    end
    return NoStream;
  endfunction

endpackage
