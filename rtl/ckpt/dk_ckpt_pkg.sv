// ============================================================================
// dk_ckpt_pkg.sv : checkpoint store code positions and entries
// ============================================================================

package dk_ckpt_pkg;

  import dk_pkg::*;

  localparam int unsigned SyndromeWidth = CkptCheckWidth - 1;

  typedef logic [CkptDataWidth-1:0][SyndromeWidth-1:0] positions_t;
  typedef logic [SyndromeWidth-1:0][CkptDataWidth-1:0] masks_t;

  // Hamming position of each data bit: the integers from 3 up that are not
  // powers of two
  function automatic positions_t data_positions();
    positions_t  positions;
    int unsigned count;
    positions = '0;
    count     = 0;
    for (int unsigned candidate = 3; candidate < 64; candidate++) begin
      if (((candidate & (candidate - 1)) != 0) && (count < CkptDataWidth)) begin
        positions[count] = SyndromeWidth'(candidate);
        count++;
      end
    end
    return positions;
  endfunction

  // data bits covered by each check bit
  function automatic masks_t check_masks();
    positions_t positions;
    masks_t     masks;
    positions = data_positions();
    for (int unsigned j = 0; j < SyndromeWidth; j++) begin
      for (int unsigned i = 0; i < CkptDataWidth; i++) begin
        masks[j][i] = positions[i][j];
      end
    end
    return masks;
  endfunction

  // decoded word of the rollback queue
  typedef struct packed {
    logic                     corrected;
    logic                     uncorrectable;
    logic [SyndromeWidth-1:0] syndrome;
    logic [CkptDataWidth-1:0] data;
  } ckpt_word_t;

endpackage
