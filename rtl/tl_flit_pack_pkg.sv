// Types shared by the flit packer and its parts
package tl_flit_pack_pkg;

  import tl_pkg::*;

  localparam int unsigned LineCountWidth = LineIndexWidth + 1;
  typedef logic [LineCountWidth-1:0] line_count_t;

  // Slot stream between message assembly and the beats
  localparam int unsigned SlotBufDepth = 16;
  localparam int unsigned SlotCountWidth = $clog2(SlotBufDepth + 1);
  localparam int unsigned HeaderGroupMax = 1 + StrobeSlots;
  localparam int unsigned PushSlotsMax = SlotsPerLine + HeaderGroupMax;
  localparam int unsigned PushCountWidth = $clog2(PushSlotsMax + 1);

  // A request message waiting for its write data to be read
  typedef struct packed {
    req_hdr_t    hdr;
    rq_block_t   block;
    line_count_t lines;
    logic        strobes;
  } req_entry_t;

  // A request message whose data has been read ahead
  typedef struct packed {
    req_hdr_t    hdr;
    line_count_t lines;
    logic        strobes;
  } asm_entry_t;

endpackage
