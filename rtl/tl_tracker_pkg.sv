// Tracker internal types
package tl_tracker_pkg;

  import tl_pkg::*;

  localparam int unsigned ReadTagWidth = $clog2(NumReadTags);
  localparam int unsigned WriteTagWidth = $clog2(NumWriteTags);
  localparam int unsigned LineSlotsPerTag = LinesPerBlock;
  localparam int unsigned ReleaseDepth = 4;
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned OutputDepth = 2;
  localparam int unsigned ReqMsgDepth = 6;
  localparam int unsigned FlushFreeDepth = 2;
  localparam int unsigned FlushDrainCycles = 3;

  typedef logic [ReadTagWidth-1:0] read_tag_t;
  typedef logic [WriteTagWidth-1:0] write_tag_t;
  typedef logic [RspBufLineWidth-1:0] buf_line_t;

  // One line on its way to an ingress port. retire marks the last line of a read tag.
  typedef struct packed {
    rd_line_t  line;
    read_tag_t tag;
    logic      retire;
  } port_line_t;

  // A released read waiting in its port, with the shared buffer lines of all its data
  typedef struct packed {
    axi_id_t                         id;
    axi_resp_e                       resp;
    piece_t                          piece;
    line_index_t                     lines_m1;
    read_tag_t                       tag;
    buf_line_t [LineSlotsPerTag-1:0] lines;
    logic                            flushed;
    logic                            stream;
  } release_tag_t;

  // The line of a released read that its port reads next. The data is read from the shared
  // buffer only when the port has room for it.
  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
    piece_t    piece;
    logic      line_last;
    read_tag_t tag;
    buf_line_t buf_line;
    logic      flushed;
    logic      stream;
  } release_line_t;

  typedef struct packed {
    port_line_t entry;
    logic       from_stream;
  } output_line_t;

  // Read tag table, both copies
  typedef struct packed {
    port_t       port;
    axi_id_t     id;
    piece_t      piece;
    line_index_t lines_m1;
    logic        stream;
  } read_info_t;

  // First copy of the tag table, read by every response header. Write tags keep their piece
  // in the low bits of info.
  typedef struct packed {
    peer_t      peer;
    read_info_t info;
  } tag_entry_t;

  // Write tag table, read when an atomic response arrives
  typedef struct packed {
    port_t   port;
    axi_id_t id;
    piece_t  piece;
    logic    store;
  } write_info_t;

  // Where the shared lines of a reserved response were put
  typedef struct packed {
    buf_line_t [LineSlotsPerTag-1:0] lines;
    axi_resp_e                       resp;
  } line_map_t;

  typedef struct packed {
    wr_done_t   done;
    write_tag_t tag;
  } port_done_t;

  typedef enum logic [2:0] {
    FlushIdle   = 3'd0,
    FlushDrain  = 3'd1,
    FlushFill   = 3'd2,
    FlushAtomic = 3'd3,
    FlushMark   = 3'd4,
    FlushEmpty  = 3'd5
  } flush_state_e;

endpackage
