// ============================================================================
// dk_diag_pkg.sv : cable diagnostic types and reset settings
// ============================================================================

package dk_diag_pkg;

  import dk_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned DiagSegments = 8;
  localparam int unsigned DiagRates = 3;
  localparam int unsigned DiagRateWords = 16;
  localparam int unsigned DiagThWidth = 16;
  localparam int unsigned DiagScaledWidth = 20;
  localparam int unsigned DiagTapWidth = 18;
  localparam int unsigned DiagIndexWidth = 8;
  localparam int unsigned DiagHybWidth = 6;
  localparam int unsigned DiagOffsetWidth = 9;
  localparam int unsigned DiagScaleWidth = 16;
  localparam int unsigned DiagDistWidth = 16;
  localparam int unsigned DiagGaWidth = 24;
  localparam int unsigned DiagMaxOutstanding = 8;

  // ==========================================================================
  // Settings, results and status
  // ==========================================================================

  typedef enum logic [2:0] {
    ClassNone         = 3'd0,
    ClassNoReflection = 3'd1,
    ClassOpen         = 3'd2,
    ClassShort        = 3'd3,
    ClassHighZ        = 3'd4,
    ClassLowZ         = 3'd5,
    ClassAborted      = 3'd6
  } diag_class_e;

  typedef struct packed {
    logic [DiagSegments-1:0][DiagThWidth-1:0] fault;
    logic [DiagSegments-1:0][DiagThWidth-1:0] mismatch;
    logic [DiagScaleWidth-1:0]                scale;
    logic [2:0]                               seg_shift;
    logic [7:0]                               cal;        // signed taps
    logic [7:0]                               skip;
    logic [DiagHybWidth-1:0]                  hyb_last;
    logic [DiagHybWidth-1:0]                  hyb_first;
  } diag_rate_cfg_t;

  typedef struct packed {
    logic                           start;     // one-cycle pulse
    logic [NumPairs-1:0]            pairs;
    logic                           polarity;
    diag_rate_cfg_t [DiagRates-1:0] rate;
  } diag_cfg_t;

  typedef struct packed {
    diag_class_e               cls;
    logic                      cut;
    logic                      tail;
    logic [DiagIndexWidth-1:0] tap;
    logic [DiagHybWidth-1:0]   hyb_tap;
    logic [DiagDistWidth-1:0]  distance;
    logic [DiagTapWidth-1:0]   peak;
    logic [DiagTapWidth-1:0]   hyb;
    logic [DiagGaWidth-1:0]    ga;
  } diag_result_t;

  typedef struct packed {
    logic       busy;
    logic [1:0] pair;
    logic       aborted;
  } diag_status_t;

  typedef struct packed {
    logic done;
    logic error;
  } diag_evt_t;

  // ==========================================================================
  // Reset settings
  // ==========================================================================

  // register words of one rate set: 0 window, 2 scale, 4 to 11 thresholds
  localparam int unsigned DiagWordWindow = 0;
  localparam int unsigned DiagWordScale = 2;
  localparam int unsigned DiagWordTh = 4;

  localparam logic [31:0] DiagWindowMask = 32'hFFFF_3F3F;
  localparam logic [31:0] DiagScaleMask = 32'h0007_FFFF;
  localparam logic [31:0] DiagThMask = 32'hFFFF_FFFF;

  typedef logic [DiagSegments-1:0][31:0] diag_th_words_t;

  localparam diag_th_words_t DiagTh10G = '{
      32'd4010 << 16 | 32'd803,
      32'd4439 << 16 | 32'd873,
      32'd5533 << 16 | 32'd1003,
      32'd7384 << 16 | 32'd867,
      32'd9522 << 16 | 32'd1498,
      32'd11778 << 16 | 32'd1859,
      32'd13815 << 16 | 32'd2341,
      32'd15000 << 16 | 32'd2299
  };

  localparam diag_th_words_t DiagTh5GFull = '{
      32'd2229 << 16 | 32'd416,
      32'd2744 << 16 | 32'd512,
      32'd3327 << 16 | 32'd643,
      32'd4193 << 16 | 32'd490,
      32'd5947 << 16 | 32'd672,
      32'd8436 << 16 | 32'd1073,
      32'd11070 << 16 | 32'd1886,
      32'd12934 << 16 | 32'd2282
  };

  localparam diag_th_words_t DiagTh2G5Full = '{
      32'd905 << 16 | 32'd183,
      32'd1249 << 16 | 32'd230,
      32'd1716 << 16 | 32'd298,
      32'd2365 << 16 | 32'd181,
      32'd3328 << 16 | 32'd351,
      32'd5158 << 16 | 32'd569,
      32'd8126 << 16 | 32'd1026,
      32'd11163 << 16 | 32'd1929
  };

  localparam diag_th_words_t DiagTh5GAp = '{
      32'd5775 << 16 | 32'd762,
      32'd6567 << 16 | 32'd819,
      32'd7829 << 16 | 32'd1073,
      32'd9170 << 16 | 32'd1163,
      32'd10525 << 16 | 32'd1546,
      32'd11789 << 16 | 32'd2009,
      32'd12816 << 16 | 32'd2282,
      32'd13365 << 16 | 32'd2173
  };

  localparam diag_th_words_t DiagTh2G5Ap = '{
      32'd2955 << 16 | 32'd391,
      32'd3478 << 16 | 32'd423,
      32'd4558 << 16 | 32'd569,
      32'd5912 << 16 | 32'd748,
      32'd7444 << 16 | 32'd946,
      32'd9039 << 16 | 32'd1096,
      32'd10511 << 16 | 32'd1893,
      32'd11852 << 16 | 32'd2048
  };

  function automatic logic [31:0] diag_reset_word(input bit ap_build, input int unsigned rate,
                                                  input int unsigned word);
    logic [31:0] window;
    logic [31:0] scale;
    diag_th_words_t th;

    case (rate)
      0: begin
        window = 32'h000F_0E02;
        scale  = 32'h0005_0CBE;
        th     = DiagTh10G;
      end
      1: begin
        window = 32'h0008_0D03;
        scale  = ap_build ? 32'h0004_197B : 32'h0005_197B;
        th     = ap_build ? DiagTh5GAp : DiagTh5GFull;
      end
      default: begin
        window = 32'h0005_0B05;
        scale  = ap_build ? 32'h0004_32F7 : 32'h0005_32F7;
        th     = ap_build ? DiagTh2G5Ap : DiagTh2G5Full;
      end
    endcase

    if (word == DiagWordWindow) begin
      return window;
    end else if (word == DiagWordScale) begin
      return scale;
    end else if (word >= DiagWordTh && word < DiagWordTh + DiagSegments) begin
      return th[word-DiagWordTh];
    end
    return '0;
  endfunction

  function automatic logic diag_word_mapped(input logic [3:0] word);
    return (word == 4'(DiagWordWindow)) || (word == 4'(DiagWordScale)) ||
           ((word >= 4'(DiagWordTh)) && (word < 4'(DiagWordTh + DiagSegments)));
  endfunction

  function automatic logic [31:0] diag_word_mask(input logic [3:0] word);
    if (word == 4'(DiagWordWindow)) begin
      return DiagWindowMask;
    end else if (word == 4'(DiagWordScale)) begin
      return DiagScaleMask;
    end else if (diag_word_mapped(word)) begin
      return DiagThMask;
    end
    return '0;
  endfunction

endpackage
