// ============================================================================
// bkd_retx.vh : retry buffer sizes and sequence arithmetic
// ============================================================================

// ---------------------------------------------------------------------------
// Buffer positions
// ---------------------------------------------------------------------------
// The buffer stream is counted in 64-byte blocks. A 256-byte flit takes
// four positions and a 68-byte flit one. At 512 bytes a row of the eight
// banks holds two 256-byte flits, so the stream wraps at an even flit count,
// one flit above an odd depth.
localparam integer RTX_BLOCKS = (RDI_BYTES >= 512) ? 8 * ((RETRY_DEPTH + 1) / 2) : 4 * RETRY_DEPTH;
localparam integer RTX_POS_W = $clog2(RTX_BLOCKS);
localparam [RTX_POS_W-1:0] RTX_BLOCKS_POS = RTX_BLOCKS[RTX_POS_W-1:0];

// ---------------------------------------------------------------------------
// Sequence arithmetic
// ---------------------------------------------------------------------------
// Numbers run 1..255 and wrap from 255 to 1. Distances are taken modulo 255
// with 255 counted as 0, so the receiver's "none yet" value 0 stands just
// behind number 1.
function automatic [7:0] seq_norm;
  input [7:0] value;
  begin
    seq_norm = (value == 8'd255) ? 8'd0 : value;
  end
endfunction

// value + count for count 0 to 8, wrapping from 255 to 1
function automatic [7:0] seq_add;
  input [7:0] value;
  input [3:0] count;
  reg [8:0] sum;
  begin
    sum     = {1'b0, value} + {5'd0, count};
    seq_add = (sum > 9'd255) ? sum[7:0] + 8'd1 : sum[7:0];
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

// ---------------------------------------------------------------------------
// Lane counts
// ---------------------------------------------------------------------------
// Set bits of a lane mask of up to eight lanes
function automatic [3:0] lane_count;
  input [7:0] bits;
  integer index;
  begin
    lane_count = 4'd0;
    for (index = 0; index < 8; index = index + 1) begin
      lane_count = lane_count + {3'd0, bits[index]};
    end
  end
endfunction
