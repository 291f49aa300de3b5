// Types shared by the request queue and its parts
package tl_req_queue_pkg;
  import tl_pkg::*;

  // A read list and a write list per class, each kept as three parts
  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned NumParts = 3;
  localparam int unsigned PartWidth = $clog2(NumParts);
  localparam int unsigned HdrCountWidth = RqEntryWidth + 1;
  localparam int unsigned BlkCountWidth = RqBlockWidth + 1;

  typedef logic [ListWidth-1:0] list_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [HdrCountWidth-1:0] hdr_count_t;
  typedef logic [BlkCountWidth-1:0] blk_count_t;

  // What the scheduler sees of an entry, less its enqueue order
  typedef struct packed {
    logic        atomic;
    port_t       port;
    axi_id_t     id;
    peer_t       peer;
    cost_t       cost;
    line_index_t lines_m1;
  } summary_t;

  typedef struct packed {
    summary_t summary;
    enq_seq_t seq;
  } head_info_t;

  // A link RAM word: the entry that follows, what the scheduler sees of it, and its class and
  // direction, so that a port list can hold entries of every class
  typedef struct packed {
    rq_entry_t  next;
    head_info_t info;
    class_t     cls;
    dir_e       dir;
  } link_t;

  // Front of a deferred list as its head RAM keeps it, in the layout of a link word
  typedef struct packed {
    rq_entry_t  entry;
    head_info_t info;
    class_t     cls;
    dir_e       dir;
  } front_t;

  // Port deferral lists, numbered 2 * port + direction
  localparam int unsigned PortListWidth = $clog2(NumPortLists);
  typedef logic [PortListWidth-1:0] port_list_t;

  function automatic port_list_t port_list_index(port_t port, dir_e dir);
    return {port, dir};
  endfunction

  // Peer lists are the deferred lists from NumPortLists on
  function automatic defer_list_t peer_list_index(peer_t peer);
    return defer_list_t'(NumPortLists) + defer_list_t'(peer);
  endfunction

  function automatic list_t list_index(class_t cls, dir_e dir);
    return {cls, dir};
  endfunction

  // What the scheduler sees of a list head
  function automatic rq_head_t head_of(logic valid, head_info_t info);
    return '{
        valid: valid,
        atomic: info.summary.atomic,
        port: info.summary.port,
        id: info.summary.id,
        peer: info.summary.peer,
        cost: info.summary.cost,
        lines_m1: info.summary.lines_m1,
        seq: info.seq
    };
  endfunction

endpackage
