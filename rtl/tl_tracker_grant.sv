// Fit flags and grant stage of the tracker. For every list we work out the fit flags of both
// heads that the scheduler can see in the next cycle and register the set of the one it will
// see, picked by the grant, and likewise for the returned head. The scheduler decides from
// these registers and takes its own grant in flight off them. The grant only drives selects in
// front of registers here, and the room and write tag debits of a grant are taken in the link
// stage from the registered grant.

`include "tl_assert.svh"

module tl_tracker_grant
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    parameter  int unsigned AxiIdWidth = 4,
    localparam int unsigned IndexWidth = PortWidth + AxiIdWidth,
    localparam int unsigned NumIndices = 1 << IndexWidth
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [NumPorts-1:0][RspBufLineWidth:0] port_cap_i,
    input logic [NumPorts-1:0][     TagWidth-1:0] port_write_tags_i,

    // Request queue and scheduler. Cost, sequence and class matter only to the scheduler.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rq_head_t     [NumClasses-1:0][1:0] head_if_kept_i,
    input  rq_head_t     [NumClasses-1:0][1:0] head_if_popped_i,
    output head_fit_t    [NumClasses-1:0][1:0] head_fit_o,
    output tags_free_t                         tags_free_o,
    output logic         [           1:0]      ready_o,
    input  grant_t                             grant_i,
    input  rq_ret_head_t                       ret_if_kept_i,
    output head_fit_t                          ret_fit_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request queue, for its loads of the returned head
    output port_room_t [NumPorts-1:0] port_room_o,

    // Send stage and flush
    input logic [1:0] queue_room_i,
    input logic       flush_idle_next_i,

    // Granted head. A deferral is no grant for us.
    output logic                   grant_valid_o,
    output logic                   grant_read_o,
    output logic                   grant_stream_o,
    output logic  [IndexWidth-1:0] grant_index_o,
    output port_t                  grant_port_o,

    // Chains
    input logic                  read_tag_ok_i,
    input logic                  write_tag_ok_i,
    input logic [NumIndices-1:0] read_busy_i,
    input logic                  read_link_valid_i,
    input logic [IndexWidth-1:0] read_link_index_i,
    input logic                  read_retire_i,
    input logic [  NumPorts-1:0] write_retire_i,

    // Room given back
    input logic                 shared_credit_i,
    input port_t                shared_credit_port_i,
    input logic  [NumPorts-1:0] port_stream_credit_i,
    input logic  [NumPorts-1:0] release_stream_credit_i,
    input logic  [NumPorts-1:0] drop_credit_i,
    input logic  [NumPorts-1:0] atomic_credit_i
);

  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned StreamCountWidth = $clog2(StreamBufLines + 1);
  localparam int unsigned SharedCountWidth = RspBufLineWidth + 1;
  localparam int unsigned DebitWidth = $clog2(LinesPerBlock + 1);
  localparam int unsigned ReadCountWidth = $clog2(NumReadTags + 1);
  localparam int unsigned WriteCountWidth = $clog2(NumWriteTags + 1);
  // Levels reach the debit in the link stage, plus the largest read, plus the largest debit
  // still in flight at the scheduler
  localparam int unsigned LevelCount = 3 * LinesPerBlock;
  // Write tag levels reach the debit in the link stage, plus the head, plus the window
  localparam int unsigned WriteLevelCount = FitWindow + 1;
  // The flags of a grant were built from the cap of two cycles before it, and the room check
  // runs one cycle after the grant
  localparam int unsigned CapCheckDelay = 3;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [FitWindow-1:0] window_t;

  // What we keep of the head each list shows, for the grant
  typedef struct packed {
    logic                  atomic;
    port_t                 port;
    logic [AxiIdWidth-1:0] id;
    line_index_t           lines_m1;
  } shown_t;

  typedef struct packed {
    logic                  valid;
    logic                  read;
    logic                  stream;
    port_t                 port;
    logic [AxiIdWidth-1:0] id;
    line_index_t           lines_m1;
  } link_grant_t;

  function automatic index_t index_of(port_t port, logic [AxiIdWidth-1:0] id);
    return {port, id};
  endfunction

  // Cost, sequence and the valid bit are the scheduler's
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic shown_t shown_of(rq_head_t head);
    return '{
        atomic: head.atomic,
        port: head.port,
        id: head.id[AxiIdWidth-1:0],
        lines_m1: head.lines_m1
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Room
  logic [StreamCountWidth-1:0] stream_free_q[NumPorts];
  logic [StreamCountWidth-1:0] stream_free_now[NumPorts];
  logic [StreamCountWidth-1:0] stream_base[NumPorts];
  logic [SharedCountWidth-1:0] shared_free_q;
  logic [SharedCountWidth-1:0] shared_free_now;
  logic [SharedCountWidth-1:0] shared_base;
  logic [SharedCountWidth-1:0] shared_used_q[NumPorts];
  logic [SharedCountWidth-1:0] shared_used_now[NumPorts];
  logic [SharedCountWidth-1:0] used_base[NumPorts];
  logic [NumPorts-1:0][LevelCount-1:0] stream_level_q;
  logic [LevelCount-1:0] shared_level_q;
  logic [NumPorts-1:0][LevelCount-1:0] headroom_q;

  // Write tags held per port
  logic [WriteCountWidth-1:0] write_used_q[NumPorts];
  logic [WriteCountWidth-1:0] write_used_now[NumPorts];
  logic [WriteCountWidth-1:0] write_used_base[NumPorts];
  logic [NumPorts-1:0][WriteLevelCount-1:0] write_level_q;

  // Port room for the request queue
  logic [RoomLevelWidth-1:0] room_cap_lines[NumPorts];
  logic [RoomLevelWidth-1:0] room_stream_lines[NumPorts];
  logic [RoomLevelWidth-1:0] room_cap_lines_q[NumPorts];
  logic [RoomLevelWidth-1:0] room_stream_lines_q[NumPorts];

  // Grant in the link stage and its debits
  link_grant_t link_q;
  logic [DebitWidth-1:0] link_lines;
  logic [DebitWidth-1:0] shared_debit;
  logic [DebitWidth-1:0] stream_debit[NumPorts];
  logic [DebitWidth-1:0] used_debit[NumPorts];
  logic [NumPorts-1:0] write_debit;

  // Flags
  window_t [NumPorts-1:0][LinesPerBlock-1:0] stream_window;
  window_t [LinesPerBlock-1:0] shared_window;
  window_t [NumPorts-1:0][LinesPerBlock-1:0] cap_window;
  window_t [NumPorts-1:0] write_cap_window;
  logic [NumIndices-1:0] read_idle;
  head_fit_t [NumLists-1:0] kept_fit;
  head_fit_t [NumLists-1:0] popped_fit;
  head_fit_t [NumLists-1:0] head_fit_q;
  shown_t [NumLists-1:0] shown_q;
  logic [NumLists-1:0] listed;
  logic [NumLists-1:0] granted;

  // Returned head
  logic return_granted;
  logic ret_keep;
  head_fit_t ret_fit_q;
  shown_t ret_shown_q;

  // Tags and readiness
  logic [ReadCountWidth-1:0] read_free_q;
  logic [WriteCountWidth-1:0] write_free_q;
  logic [ReadCountWidth-1:0] read_free_now;
  logic [WriteCountWidth-1:0] write_free_now;
  tags_free_t tags_free_q;
  logic [1:0] ready_q;

  // Granted head
  shown_t grant_head;
  int shared_total;
  int write_total;

  // ---------------------------------------------------------------------------
  // Link stage
  // ---------------------------------------------------------------------------

  // A deferral pops its class list like a grant but takes nothing here. A returned grant takes
  // the returned head and leaves the class lists alone.
  assign return_granted = grant_i.valid && grant_i.kind == GrantReturn;
  assign grant_valid_o  = grant_sends(grant_i);

  always_comb begin
    grant_head = '0;
    for (int unsigned list = 0; list < NumLists; list++) begin
      listed[list]  = {grant_i.cls, grant_i.dir} == ListWidth'(list);
      granted[list] = grant_pops_class(grant_i) && listed[list];
      grant_head |= listed[list] ? shown_q[list] : '0;
    end
    if (grant_i.kind == GrantReturn) begin
      grant_head = ret_shown_q;
    end
  end

  assign grant_read_o   = grant_i.dir == DirRead;
  assign grant_stream_o = grant_i.stream;
  assign grant_index_o  = index_of(grant_head.port, grant_head.id);
  assign grant_port_o   = grant_head.port;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
    end else begin
      link_q.valid <= grant_valid_o;
      link_q.read <= grant_read_o;
      link_q.stream <= grant_i.stream;
      link_q.port <= grant_head.port;
      link_q.id <= grant_head.id;
      link_q.lines_m1 <= grant_head.lines_m1;
    end
  end

  assign link_lines = link_q.read ? DebitWidth'(link_q.lines_m1) + 1'b1 : DebitWidth'(1);

  always_comb begin
    shared_debit = '0;
    if (link_q.valid && link_q.read && !link_q.stream) begin
      shared_debit = link_lines;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_debit[port] = '0;
      used_debit[port]   = '0;
      write_debit[port]  = link_q.valid && !link_q.read && link_q.port == port_t'(port);
      if (link_q.valid && link_q.port == port_t'(port)) begin
        if (link_q.stream) begin
          stream_debit[port] = link_lines;
        end else if (link_q.read) begin
          used_debit[port] = link_lines;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Room counts and levels
  // ---------------------------------------------------------------------------

  // The counts are kept without the debit of the grant in the link stage, which is taken off
  // here, and with the room returned in this cycle
  always_comb begin
    shared_free_now = shared_free_q - SharedCountWidth'(shared_debit);
    shared_base = shared_free_now + SharedCountWidth'(shared_credit_i);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_free_now[port] = stream_free_q[port] - StreamCountWidth'(stream_debit[port]);
      shared_used_now[port] = shared_used_q[port] + SharedCountWidth'(used_debit[port]);
      stream_base[port] = stream_free_now[port] + StreamCountWidth'(port_stream_credit_i[port]) +
          StreamCountWidth'(release_stream_credit_i[port]) +
          StreamCountWidth'(drop_credit_i[port]) + StreamCountWidth'(atomic_credit_i[port]);
      used_base[port] = shared_used_now[port] -
          SharedCountWidth'(shared_credit_i && shared_credit_port_i == port_t'(port));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_free_q <= SharedCountWidth'(RspBufLines);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port] <= StreamCountWidth'(StreamBufLines);
        shared_used_q[port] <= '0;
      end
    end else begin
      shared_free_q <= shared_base;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port] <= stream_base[port];
        shared_used_q[port] <= used_base[port];
      end
    end
  end

  // Level k says k more lines fit. The grant of this cycle is left out, because it is the
  // debit in the link stage of the next cycle. The cap is compared without a subtraction,
  // which would wrap once a lowered cap falls under what a port already holds. A cap as large
  // as the buffer holds nothing back, so its flags stay set and the port is never taken as
  // held by its cap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_level_q <= '0;
      shared_level_q <= '0;
      headroom_q     <= '0;
    end else begin
      for (int unsigned level = 1; level <= LevelCount; level++) begin
        shared_level_q[level-1] <= int'(shared_base) >= int'(level);
        for (int unsigned port = 0; port < NumPorts; port++) begin
          stream_level_q[port][level-1] <= int'(stream_base[port]) >= int'(level);
          headroom_q[port][level-1] <= int'(used_base[port]) + int'(level) <=
              int'(port_cap_i[port]) || int'(port_cap_i[port]) >= RspBufLines;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write tags per port
  // ---------------------------------------------------------------------------

  // A write or atomic holds a tag of its port from the link stage until the tag retires. The
  // levels are built like the room levels, so a lowered cap never wraps.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      write_used_now[port]  = write_used_q[port] + WriteCountWidth'(write_debit[port]);
      write_used_base[port] = write_used_now[port] - WriteCountWidth'(write_retire_i[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_level_q <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        write_used_q[port] <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        write_used_q[port] <= write_used_base[port];
        for (int unsigned level = 1; level <= WriteLevelCount; level++) begin
          write_level_q[port][level-1] <= int'(write_used_base[port]) + int'(level) <=
              int'(port_write_tags_i[port]) || int'(port_write_tags_i[port]) >= NumWriteTags;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port room
  // ---------------------------------------------------------------------------

  // Free cap and streaming lines, saturating at the largest read. We take the counts before the
  // room returned in this cycle, which comes late from the release and the ports, and so keep
  // these registers off that path. Returned room then shows one cycle later, which only ever
  // holds back a load. The write tag bit is level 1 of the write tags.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      room_cap_lines[port] = '0;
      room_stream_lines[port] = '0;
      for (int unsigned level = 1; level <= LinesPerBlock; level++) begin
        room_cap_lines[port] += RoomLevelWidth'(int'(shared_used_now[port]) + int'(level) <=
                                                int'(port_cap_i[port]));
        room_stream_lines[port] += RoomLevelWidth'(int'(stream_free_now[port]) >= int'(level));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        room_cap_lines_q[port]    <= '0;
        room_stream_lines_q[port] <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        room_cap_lines_q[port]    <= room_cap_lines[port];
        room_stream_lines_q[port] <= room_stream_lines[port];
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_room_o[port].cap_lines = room_cap_lines_q[port];
      port_room_o[port].stream_lines = room_stream_lines_q[port];
      port_room_o[port].write_tag = write_level_q[port][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Fit flags
  // ---------------------------------------------------------------------------

  // Flag e of a head of n lines is level d + n + e, d being the debit of its port in the link
  // stage. The windows per port and length come from registers only, and the head's port and
  // length pick one. The shifts bring in zeros, so levels above the top read as no room.
  always_comb begin
    for (int unsigned lines_m1 = 0; lines_m1 < LinesPerBlock; lines_m1++) begin
      shared_window[lines_m1] = window_t'(shared_level_q >> (int'(shared_debit) + lines_m1));
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_window[port][lines_m1] =
            window_t'(stream_level_q[port] >> (int'(stream_debit[port]) + lines_m1));
        cap_window[port][lines_m1] =
            window_t'(headroom_q[port] >> (int'(used_debit[port]) + lines_m1));
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      write_cap_window[port] = window_t'(write_level_q[port] >> write_debit[port]);
    end
  end

  // IDs with no read outstanding. The grant in the link stage is not yet in the ID table.
  always_comb begin
    read_idle = ~read_busy_i;
    if (read_link_valid_i) begin
      read_idle[read_link_index_i] = 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_fit_t fit_of(rq_head_t head, logic read);
    head_fit_t fit;
    fit = '0;
    if (read) begin
      fit.idle = read_idle[index_of(head.port, head.id[AxiIdWidth-1:0])];
      fit.stream = stream_window[head.port][head.lines_m1];
      fit.shared = shared_window[head.lines_m1];
      fit.cap = cap_window[head.port][head.lines_m1];
    end else begin
      fit.stream = stream_window[head.port][0];
      fit.cap = write_cap_window[head.port];
    end
    return fit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      logic read;
      read = dir_e'(list % 2) == DirRead;
      kept_fit[list] = fit_of(head_if_kept_i[list/2][list%2], read);
      popped_fit[list] = fit_of(head_if_popped_i[list/2][list%2], read);
    end
  end

  // The grant only picks between the two sets in front of the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fit_q <= '0;
      shown_q    <= '0;
    end else begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        if (granted[list]) begin
          head_fit_q[list] <= popped_fit[list];
          shown_q[list]    <= shown_of(head_if_popped_i[list/2][list%2]);
        end else begin
          head_fit_q[list] <= kept_fit[list];
          shown_q[list]    <= shown_of(head_if_kept_i[list/2][list%2]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      head_fit_o[list/2][list%2] = head_fit_q[list];
    end
  end

  // The returned head is worked out like a class head of its direction. Its register empties
  // at the end of the cycle of its grant, so the flags then read as no head.
  assign ret_keep = ret_if_kept_i.head.valid && !return_granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_fit_q   <= '0;
      ret_shown_q <= '0;
    end else begin
      ret_fit_q   <= ret_keep ? fit_of(ret_if_kept_i.head, ret_if_kept_i.dir == DirRead) : '0;
      ret_shown_q <= ret_keep ? shown_of(ret_if_kept_i.head) : '0;
    end
  end

  assign ret_fit_o = ret_fit_q;

  // ---------------------------------------------------------------------------
  // Free tags and readiness
  // ---------------------------------------------------------------------------

  // Our own copy of the free tag counts, debited from the grant in the link stage, so the late
  // grant stays out of the adders. The chains keep the counts that decide.
  always_comb begin
    read_free_now  = read_free_q - ReadCountWidth'(link_q.valid && link_q.read);
    write_free_now = write_free_q - WriteCountWidth'(link_q.valid && !link_q.read);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_free_q  <= ReadCountWidth'(NumReadTags);
      write_free_q <= WriteCountWidth'(NumWriteTags);
      tags_free_q  <= '0;
      ready_q      <= '0;
    end else begin
      read_free_q <= read_free_now + ReadCountWidth'(read_retire_i);
      write_free_q <= write_free_now + WriteCountWidth'(write_retire_i != '0);
      tags_free_q.read_one <= read_free_now >= ReadCountWidth'(1);
      tags_free_q.read_two <= read_free_now >= ReadCountWidth'(2);
      tags_free_q.write_one <= write_free_now >= WriteCountWidth'(1);
      tags_free_q.write_two <= write_free_now >= WriteCountWidth'(2);
      ready_q <= flush_idle_next_i ? queue_room_i : '0;
    end
  end

  assign tags_free_o = tags_free_q;
  assign ready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Every grant against the counts themselves, which do not use the flags
  `TL_ASSERT(GrantKindKnown_A,
             grant_i.valid |-> !$isunknown(grant_i.kind))
  `TL_ASSERT(GrantWhenReady_A, grant_valid_o |-> (link_q.valid ? ready_o[1] : ready_o[0]))
  `TL_ASSERT(GrantTagFree_A, grant_valid_o |-> (grant_read_o ? read_tag_ok_i : write_tag_ok_i))
  `TL_ASSERT(ReadCountMatches_A, (read_free_now != '0) == read_tag_ok_i)
  `TL_ASSERT(WriteCountMatches_A, (write_free_now != '0) == write_tag_ok_i)
  `TL_ASSERT(GrantAtomicHome_A,
             grant_valid_o && !grant_read_o |-> grant_i.stream == grant_head.atomic)
  `TL_ASSERT_KNOWN(ReadyKnown_A, ready_o)

  for (genvar list = 0; list < NumLists; list++) begin : g_head_checks
    `TL_ASSERT(KeptIdInRange_A,
               head_if_kept_i[list/2][list%2].valid |-> (head_if_kept_i[list/2][list%2].id >> AxiIdWidth) == '0)
    `TL_ASSERT(PoppedIdInRange_A,
               head_if_popped_i[list/2][list%2].valid |-> (head_if_popped_i[list/2][list%2].id >> AxiIdWidth) == '0)
  end

`ifndef SYNTHESIS
  logic [NumPorts-1:0][$bits(port_cap_i[0])-1:0] port_cap_q[CapCheckDelay];
  logic [NumPorts-1:0][TagWidth-1:0] write_cap_q[CapCheckDelay];
  always_ff @(posedge clk_i) begin
    port_cap_q[0]  <= port_cap_i;
    write_cap_q[0] <= port_write_tags_i;
    for (int unsigned stage = 1; stage < CapCheckDelay; stage++) begin
      port_cap_q[stage]  <= port_cap_q[stage-1];
      write_cap_q[stage] <= write_cap_q[stage-1];
    end
  end

  // The request queue loads the returned head only when it fits the port room of the load
  // cycle, which was built from the caps of the cycle before. We keep those caps with the head
  // and take them into the link stage with its grant.
  logic                              ret_valid_q;
  class_t                            ret_cls_q;
  dir_e                              ret_dir_q;
  logic   [$bits(port_cap_i[0])-1:0] ret_load_cap_q;
  logic   [            TagWidth-1:0] ret_load_write_cap_q;
  logic                              link_returned_q;
  logic   [$bits(port_cap_i[0])-1:0] link_load_cap_q;
  logic   [            TagWidth-1:0] link_load_write_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_cls_q <= '0;
      ret_dir_q <= DirRead;
      ret_load_cap_q <= '0;
      ret_load_write_cap_q <= '0;
      link_returned_q <= 1'b0;
      link_load_cap_q <= '0;
      link_load_write_cap_q <= '0;
    end else begin
      ret_valid_q <= ret_keep;
      ret_cls_q   <= ret_if_kept_i.cls;
      ret_dir_q   <= ret_if_kept_i.dir;
      if (ret_if_kept_i.head.valid && !ret_valid_q) begin
        ret_load_cap_q <= port_cap_q[0][ret_if_kept_i.head.port];
        ret_load_write_cap_q <= write_cap_q[0][ret_if_kept_i.head.port];
      end
      link_returned_q <= return_granted;
      link_load_cap_q <= ret_load_cap_q;
      link_load_write_cap_q <= ret_load_write_cap_q;
    end
  end
`endif
  `TL_ASSERT(SharedRoomInRange_A, int'(shared_free_q) <= RspBufLines)
  `TL_ASSERT(GrantSharedFree_A, int'(shared_free_q) >= int'(shared_debit))
  `TL_ASSERT(
      GrantWithinCap_A,
      link_q.valid && !link_returned_q && link_q.read && !link_q.stream |-> int'(shared_used_now[link_q.port]) <= int'(port_cap_q[CapCheckDelay-1][link_q.port]))
  `TL_ASSERT(
      GrantWithinWriteCap_A,
      link_q.valid && !link_returned_q && !link_q.read |-> int'(write_used_now[link_q.port]) <= int'(write_cap_q[CapCheckDelay-1][link_q.port]))

  // A returned grant ignores the caps. It may only go past a cap lowered after its load.
  `TL_ASSERT(GrantReturnShown_A,
             return_granted |-> ret_valid_q && grant_i.cls == ret_cls_q && grant_i.dir == ret_dir_q)
  `TL_ASSERT(
      ReturnWithinLoadCap_A,
      link_q.valid && link_returned_q && link_q.read && !link_q.stream |-> int'(shared_used_now[link_q.port]) <= int'(link_load_cap_q))
  `TL_ASSERT(
      ReturnWithinLoadWriteCap_A,
      link_q.valid && link_returned_q && !link_q.read |-> int'(write_used_now[link_q.port]) <= int'(link_load_write_cap_q))
  `TL_ASSERT(GrantStreamOldest_A,
             link_q.valid && link_q.read && link_q.stream |-> read_busy_i[index_of(link_q.port, link_q.id)] == 1'b0)

  for (genvar port = 0; port < NumPorts; port++) begin : g_room_checks
    `TL_ASSERT(GrantStreamFree_A, int'(stream_free_q[port]) >= int'(stream_debit[port]))
    `TL_ASSERT(StreamRoomInRange_A, int'(stream_free_now[port]) <= StreamBufLines)
    `TL_ASSERT(SharedUsedInRange_A, int'(shared_used_now[port]) <= RspBufLines)
    `TL_ASSERT(WriteRetireHeld_A, write_retire_i[port] |-> write_used_now[port] != '0)
  end

  // Room and write tag accounting
  always_comb begin
    shared_total = int'(shared_free_now);
    write_total  = int'(write_free_now);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      shared_total += int'(shared_used_now[port]);
      write_total += int'(write_used_now[port]);
    end
  end
  `TL_ASSERT(SharedRoomConserved_A, shared_total == RspBufLines)
  `TL_ASSERT(WriteTagsConserved_A, write_total == NumWriteTags)
  `TL_ASSERT(WriteRetireOneHot_A, $onehot0(write_retire_i))

endmodule
