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
    32'd4016 << 16 | 32'd803,
    32'd4365 << 16 | 32'd873,
    32'd5014 << 16 | 32'd1003,
    32'd6793 << 16 | 32'd1359,
    32'd8920 << 16 | 32'd1784,
    32'd11283 << 16 | 32'd2257,
    32'd13626 << 16 | 32'd2725,
    32'd15487 << 16 | 32'd3097
  };

  localparam diag_th_words_t DiagTh5GFull = '{
    32'd2081 << 16 | 32'd416,
    32'd2561 << 16 | 32'd512,
    32'd3217 << 16 | 32'd643,
    32'd3770 << 16 | 32'd754,
    32'd5189 << 16 | 32'd1038,
    32'd7599 << 16 | 32'd1520,
    32'd10414 << 16 | 32'd2083,
    32'd13043 << 16 | 32'd2609
  };

  localparam diag_th_words_t DiagTh2G5Full = '{
    32'd917 << 16 | 32'd183,
    32'd1148 << 16 | 32'd230,
    32'd1489 << 16 | 32'd298,
    32'd2203 << 16 | 32'd441,
    32'd2933 << 16 | 32'd587,
    32'd4210 << 16 | 32'd842,
    32'd7070 << 16 | 32'd1414,
    32'd10395 << 16 | 32'd2079
  };

  localparam diag_th_words_t DiagTh5GAp = '{
    32'd5739 << 16 | 32'd1148,
    32'd6326 << 16 | 32'd1265,
    32'd7599 << 16 | 32'd1520,
    32'd8981 << 16 | 32'd1796,
    32'd10414 << 16 | 32'd2083,
    32'd11812 << 16 | 32'd2362,
    32'd13043 << 16 | 32'd2609,
    32'd13925 << 16 | 32'd2785
  };

  localparam diag_th_words_t DiagTh2G5Ap = '{
    32'd3085 << 16 | 32'd617,
    32'd3212 << 16 | 32'd642,
    32'd4210 << 16 | 32'd842,
    32'd5531 << 16 | 32'd1106,
    32'd7070 << 16 | 32'd1414,
    32'd8748 << 16 | 32'd1750,
    32'd10395 << 16 | 32'd2079,
    32'd11718 << 16 | 32'd2344
  };

  function automatic logic [31:0] diag_reset_word(input bit ap_build, input int unsigned rate,
                                                  input int unsigned word);
    logic [31:0] window;
    logic [31:0] scale;
    diag_th_words_t th;

    case (rate)
      0: begin
        window = 32'h000E_0E02;
        scale  = 32'h0005_0CBE;
        th     = DiagTh10G;
      end
      1: begin
        window = 32'h0007_0D03;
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
