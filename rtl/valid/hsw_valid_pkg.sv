// Validity tracker internal types
package hsw_valid_pkg;

  import hsw_pkg::*;

  // Bitmap cache geometry
  localparam int unsigned BmLineBits = AxiDataWidth;
  localparam int unsigned BmBitWidth = $clog2(BmLineBits);
  localparam int unsigned BmKeyWidth = PpaWidth - BmBitWidth;
  localparam int unsigned BmSlots = 64;
  localparam int unsigned BmSlotWidth = $clog2(BmSlots);
  localparam int unsigned BmMshrs = 32;
  localparam int unsigned BmMshrWidth = $clog2(BmMshrs);
  localparam int unsigned BmWbDepth = 32;
  localparam int unsigned BmWbWidth = $clog2(BmWbDepth);
  localparam int unsigned BmChunkDepth = 4;

  typedef logic [BmKeyWidth-1:0] bm_key_t;
  typedef logic [BmLineBits-1:0] bm_line_t;

  typedef enum logic [2:0] {
    BmClear     = 3'd0,
    BmSet       = 3'd1,
    BmTouch     = 3'd2,
    BmFill      = 3'd3,
    BmChunkRead = 3'd4
  } bm_kind_e;

  // Bit update or chunk touch from the record sequencer
  typedef struct packed {
    bm_kind_e              kind;
    bm_key_t               key;
    logic [BmBitWidth-1:0] bit_index;
  } bm_op_t;

endpackage
