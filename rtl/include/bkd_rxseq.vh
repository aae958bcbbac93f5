// ============================================================================
// bkd_rxseq.vh : receive sequence arithmetic
// ============================================================================

localparam [7:0] RXS_DUP_SPAN = BKD_SEQ_DUP_SPAN[7:0];

// ---------------------------------------------------------------------------
// Sequence arithmetic
// ---------------------------------------------------------------------------
// Numbers run 1..255. Arithmetic is modulo 255 with 255 taken as 0.
function automatic [7:0] seq_norm;
  input [7:0] value;
  begin
    seq_norm = (value == 8'd255) ? 8'd0 : value;
  end
endfunction

function automatic [7:0] seq_inc;
  input [7:0] value;
  begin
    seq_inc = (value == 8'd255) ? 8'd1 : value + 8'd1;
  end
endfunction

function automatic [7:0] seq_dist;
  input [7:0] later;
  input [7:0] earlier;
  reg [8:0] diff;
  begin
    diff     = {1'b0, seq_norm(later)} - {1'b0, seq_norm(earlier)};
    seq_dist = diff[8] ? diff[7:0] + 8'd255 : diff[7:0];
  end
endfunction
