// Component cursor of the whitening solver

module aly_white_cursor
  import aly_white_pkg::*;
(
    input  phase_e  phase,
    input  index_t  step,
    input  index_t  last_layer,
    input  logic    whiten,
    input  cursor_t cursor,
    output cursor_t cursor_next,
    output phase_e  phase_after,
    output logic    phase_after_valid,
    output cursor_t cursor_first,
    output index_t  term_last,
    output logic    term_parts
);

  // index ranges of the components of a phase
  function automatic index_t first_row(phase_e kind, index_t pivot);
    case (kind)
      PH_ROW:   return pivot;
      PH_SCHUR: return pivot + 1'b1;
      default:  return '0;
    endcase
  endfunction

  function automatic index_t last_row(phase_e kind, index_t pivot, index_t top);
    case (kind)
      PH_VOFF: return pivot - 1'b1;
      PH_ROW:  return pivot;
      PH_NUPD: return pivot;
      default: return top;
    endcase
  endfunction

  function automatic index_t first_col(phase_e kind, index_t pivot, index_t row);
    case (kind)
      PH_MEAN, PH_COV, PH_SCHUR: return row;
      PH_VOFF: return pivot;
      PH_ROW, PH_NUPD: return pivot + 1'b1;
      default: return '0;
    endcase
  endfunction

  function automatic index_t last_col(phase_e kind, index_t pivot, index_t row, index_t top,
                                      logic full);
    case (kind)
      PH_MEAN: return full ? top : row;
      PH_VOFF: return pivot;
      default: return top;
    endcase
  endfunction

  function automatic logic real_only(phase_e kind, index_t row, index_t col);
    return (kind == PH_MEAN || kind == PH_COV || kind == PH_SCHUR) && (row == col);
  endfunction


  // first component of the phase that follows the current one
  always_comb begin
    phase_after = phase;
    phase_after_valid = 1'b0;
    case (phase)
      PH_VOFF: begin
        if (!phase_empty(PH_ROW, step, last_layer)) begin
          phase_after = PH_ROW;
          phase_after_valid = 1'b1;
        end
      end
      PH_ROW: begin
        phase_after = PH_SCHUR;
        phase_after_valid = 1'b1;
      end
      PH_SCHUR: begin
        phase_after = PH_NUPD;
        phase_after_valid = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    cursor_first.valid = 1'b1;
    cursor_first.i = first_row(phase_after, step);
    cursor_first.j = first_col(phase_after, step, cursor_first.i);
    cursor_first.comp = 1'b0;
  end

  // next component of the current phase
  always_comb begin
    cursor_next = cursor;
    if (!cursor.comp && !real_only(phase, cursor.i, cursor.j)) begin
      cursor_next.comp = 1'b1;
    end else if (cursor.j < last_col(phase, step, cursor.i, last_layer, whiten)) begin
      cursor_next.j = cursor.j + 1'b1;
      cursor_next.comp = 1'b0;
    end else if (cursor.i < last_row(phase, step, last_layer)) begin
      cursor_next.i = cursor.i + 1'b1;
      cursor_next.j = first_col(phase, step, cursor.i + 1'b1);
      cursor_next.comp = 1'b0;
    end else begin
      cursor_next.valid = 1'b0;
    end
  end

  // products of the current component
  always_comb begin
    case (phase)
      PH_COV: begin
        term_last  = last_layer;
        term_parts = 1'b1;
      end
      PH_SCHUR, PH_NUPD: begin
        term_last  = step;
        term_parts = 1'b1;
      end
      PH_CHAN: begin
        term_last  = cursor.j;
        term_parts = 1'b1;
      end
      default: begin
        term_last  = '0;
        term_parts = 1'b0;
      end
    endcase
  end

endmodule
