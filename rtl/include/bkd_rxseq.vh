// ============================================================================
// bkd_rxseq.vh : receive sequence arithmetic and delivery masks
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

// ---------------------------------------------------------------------------
// Byte masks of a delivered 256-byte flit
// ---------------------------------------------------------------------------
localparam [7:0] RXS_KEEP_ALL = 8'hFF;
localparam [7:0] RXS_KEEP_PROTID = 8'hC0;
localparam [7:0] RXS_KEEP_NONE = 8'h00;

// Format 3: header at 236, CRCs at 242..245, zero tail to 255
function automatic [7:0] mask_std_end;
  input integer offset;
  begin
    if (offset == BKD_HDR_OFS_F3) mask_std_end = RXS_KEEP_PROTID;
    else if (offset == BKD_HDR_OFS_F3 + 1) mask_std_end = RXS_KEEP_NONE;
    else if (offset >= BKD_F34_CRC0_OFS) mask_std_end = RXS_KEEP_NONE;
    else mask_std_end = RXS_KEEP_ALL;
  end
endfunction

// Format 4: header at 0, CRCs at 242..245, zero tail to 255
function automatic [7:0] mask_std_start;
  input integer offset;
  begin
    if (offset == BKD_HDR_OFS_OTHER) mask_std_start = RXS_KEEP_PROTID;
    else if (offset == BKD_HDR_OFS_OTHER + 1) mask_std_start = RXS_KEEP_NONE;
    else if (offset >= BKD_F34_CRC0_OFS) mask_std_start = RXS_KEEP_NONE;
    else mask_std_start = RXS_KEEP_ALL;
  end
endfunction

// Formats 5 and 6: header at 0, CRCs at 126..127 and 254..255
function automatic [7:0] mask_lat;
  input integer offset;
  begin
    if (offset == BKD_HDR_OFS_OTHER) mask_lat = RXS_KEEP_PROTID;
    else if (offset == BKD_HDR_OFS_OTHER + 1) mask_lat = RXS_KEEP_NONE;
    else if ((offset == BKD_F56_CRC0_OFS) || (offset == BKD_F56_CRC0_OFS + 1))
      mask_lat = RXS_KEEP_NONE;
    else if (offset >= BKD_F56_CRC1_OFS) mask_lat = RXS_KEEP_NONE;
    else mask_lat = RXS_KEEP_ALL;
  end
endfunction
