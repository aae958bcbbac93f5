// ============================================================================
// bkd_retx.vh : retry buffer sizes and sequence arithmetic
// ============================================================================

// ---------------------------------------------------------------------------
// Buffer slots
// ---------------------------------------------------------------------------
localparam integer RTX_SLOT_W = (RETRY_DEPTH > 1) ? $clog2(RETRY_DEPTH) : 1;
localparam integer RTX_DEPTH_INT = RETRY_DEPTH;
localparam [RTX_SLOT_W-1:0] RTX_DEPTH_SLOT = RTX_DEPTH_INT[RTX_SLOT_W-1:0];

// ---------------------------------------------------------------------------
// Sequence arithmetic
// ---------------------------------------------------------------------------
// Numbers run 1..255 and wrap from 255 to 1.
function automatic [7:0] seq_inc;
  input [7:0] value;
  begin
    seq_inc = (value == 8'd255) ? 8'd1 : value + 8'd1;
  end
endfunction
