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

  // A peer's limited flag as an AND with its decoded index and an OR over all, so the late flags
  // meet a shallow tree rather than a 64-way select
  function automatic logic peer_limited_in(logic [NumPeers-1:0] limited, peer_t peer);
    logic [NumPeers-1:0] decoded;
    decoded = '0;
    decoded[peer] = 1'b1;
    return (limited & decoded) != '0;
  endfunction

  // Lowest bit set, alone
  function automatic logic [NumPortLists-1:0] lowest_set(logic [NumPortLists-1:0] bits);
    logic [NumPortLists-1:0] lowest;
    logic found;
    lowest = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NumPortLists; i++) begin
      lowest[i] = bits[i] && !found;
      found = found || bits[i];
    end
    return lowest;
  endfunction

  // Deferred list helpers
  typedef logic [RoomLevelWidth-1:0] level_t;

  function automatic level_t level_less(level_t level, level_t lines);
    return (level > lines) ? level - lines : '0;
  endfunction

  function automatic port_t port_of(port_list_t list);
    return port_t'(list >> 1);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dir_e dir_of(port_list_t list);
    return dir_e'(list[0]);
  endfunction

  function automatic logic is_peer_list(defer_list_t list);
    return list >= defer_list_t'(NumPortLists);
  endfunction

  function automatic peer_t peer_of(defer_list_t list);
    return peer_t'(list - defer_list_t'(NumPortLists));
  endfunction

  // Whether a port can take a deferred list's front
  function automatic logic port_takes(head_info_t info, dir_e dir, port_room_t room);
    level_t lines;
    lines = level_t'(info.summary.lines_m1) + 1'b1;
    if (dir == DirRead) begin
      return lines <= room.cap_lines;
    end
    return room.write_tag && (!info.summary.atomic || room.stream_lines != '0);
  endfunction

  // A class head granted in the cycle before, for the load check
  typedef struct packed {
    logic        valid;
    port_t       port;
    dir_e        dir;
    logic        atomic;
    logic        stream;
    line_index_t lines_m1;
  } class_grant_t;

  // Room that grants took from a port and its levels do not show yet, as lines and a write tag
  localparam int unsigned TakenWidth = RoomLevelWidth + 1;

  typedef struct packed {
    logic [TakenWidth-1:0] cap_lines;
    logic [TakenWidth-1:0] stream_lines;
    logic                  write_tag;
  } taken_t;

  function automatic taken_t taken_by(dir_e dir, logic atomic, logic stream, level_t lines);
    taken_t taken;
    taken = '0;
    if (dir == DirRead) begin
      if (stream) begin
        taken.stream_lines = TakenWidth'(lines);
      end else begin
        taken.cap_lines = TakenWidth'(lines);
      end
    end else begin
      taken.write_tag = 1'b1;
      taken.stream_lines = TakenWidth'(atomic);
    end
    return taken;
  endfunction

  function automatic taken_t taken_sum(taken_t a, taken_t b);
    return '{
        cap_lines: a.cap_lines + b.cap_lines,
        stream_lines: a.stream_lines + b.stream_lines,
        write_tag: a.write_tag || b.write_tag
    };
  endfunction

  // Whether a port can take a front once what was taken is off its room, with the sum on the
  // front's side so that the late room meets only a compare
  function automatic logic port_fits(head_info_t info, dir_e dir, port_room_t room,
                                     taken_t taken);
    logic [TakenWidth:0] need;
    if (dir == DirRead) begin
      need = (TakenWidth + 1)'(info.summary.lines_m1) + 1'b1 + (TakenWidth + 1)'(taken.cap_lines);
      return need <= (TakenWidth + 1)'(room.cap_lines);
    end
    return room.write_tag && !taken.write_tag &&
        (!info.summary.atomic || (TakenWidth + 1)'(room.stream_lines) >
                                 (TakenWidth + 1)'(taken.stream_lines));
  endfunction

  // Room left after a grant of that many lines, streamed or not, to the port
  function automatic port_room_t room_after(port_room_t room, dir_e dir, logic atomic,
                                            logic stream, level_t lines);
    port_room_t after;
    after = room;
    if (dir == DirRead) begin
      if (stream) begin
        after.stream_lines = level_less(room.stream_lines, lines);
      end else begin
        after.cap_lines = level_less(room.cap_lines, lines);
      end
    end else begin
      // One more write tag may reach the cap
      after.write_tag = 1'b0;
      if (atomic) begin
        after.stream_lines = level_less(room.stream_lines, level_t'(1));
      end
    end
    return after;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
