// Head status and grant stage of the tracker. We tell the scheduler for every head whether a
// tag and a home for its response are free, and fix the home of the granted head in the grant
// cycle. Tags are debited by the chains in the grant cycle and room here one cycle later, so the
// room counts and levels are kept without the newest debit and it is taken off in front of the
// lookup instead. The head status also leaves out the read that is still in the link stage.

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

    // Scheduler. Cost, sequence and class matter only to the scheduler.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rq_head_t     [NumClasses-1:0][1:0] head_i,
    output head_status_t [NumClasses-1:0][1:0] head_status_o,
    output logic                               ready_o,
    input  grant_t                             grant_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Send stage and flush
    input logic queue_room_i,
    input logic flush_idle_i,

    // Granted head
    output logic                  grant_read_o,
    output logic                  grant_stream_o,
    output logic [IndexWidth-1:0] grant_index_o,

    // Chains
    input logic                  read_tag_ok_i,
    input logic                  write_tag_ok_i,
    input logic [NumIndices-1:0] read_busy_i,
    input logic                  read_link_valid_i,
    input logic [IndexWidth-1:0] read_link_index_i,

    // Room given back
    input logic                 shared_credit_i,
    input port_t                shared_credit_port_i,
    input logic  [NumPorts-1:0] port_stream_credit_i,
    input logic  [NumPorts-1:0] release_stream_credit_i,
    input logic  [NumPorts-1:0] drop_credit_i,
    input logic  [NumPorts-1:0] atomic_credit_i
);

  localparam int unsigned StreamCountWidth = $clog2(StreamBufLines + 1);
  localparam int unsigned SharedCountWidth = RspBufLineWidth + 1;
  localparam int unsigned DebitWidth = $clog2(LinesPerBlock + 1);
  // Room levels reach the largest debit plus the largest read
  localparam int unsigned LevelCount = 2 * LinesPerBlock;

  typedef logic [IndexWidth-1:0] index_t;

  // Room
  logic [StreamCountWidth-1:0] stream_free_q[NumPorts];
  logic [StreamCountWidth-1:0] stream_free_d[NumPorts];
  logic [SharedCountWidth-1:0] shared_free_q;
  logic [SharedCountWidth-1:0] shared_free_d;
  logic [SharedCountWidth-1:0] shared_used_q[NumPorts];
  logic [SharedCountWidth-1:0] shared_used_d[NumPorts];
  logic [NumPorts-1:0][LevelCount-1:0] stream_level_q;
  logic [LevelCount-1:0] shared_level_q;
  logic [NumPorts-1:0][LevelCount-1:0] headroom_q;
  logic [NumPorts-1:0][LinesPerBlock-1:0] stream_fit;
  logic [NumPorts-1:0][LinesPerBlock-1:0] shared_fit;

  // Debits
  logic [DebitWidth-1:0] grant_lines;
  logic [DebitWidth-1:0] shared_debit;
  logic [DebitWidth-1:0] stream_debit[NumPorts];
  logic [DebitWidth-1:0] used_debit[NumPorts];
  logic [DebitWidth-1:0] shared_debit_q;
  logic [DebitWidth-1:0] stream_debit_q[NumPorts];
  logic [DebitWidth-1:0] used_debit_q[NumPorts];
  logic [SharedCountWidth-1:0] shared_free_now;
  logic [StreamCountWidth-1:0] stream_free_now[NumPorts];
  logic [SharedCountWidth-1:0] shared_used_now[NumPorts];
  logic [SharedCountWidth-1:0] shared_base;
  logic [StreamCountWidth-1:0] stream_base[NumPorts];
  logic [SharedCountWidth-1:0] used_base[NumPorts];

  // Granted head
  logic grant;
  logic grant_read;
  logic grant_stream;
  port_t grant_port;

  logic [NumIndices-1:0] read_idle;
  logic out_of_reset_q;
  int shared_total;

  function automatic index_t index_of(port_t port, logic [AxiIdWidth-1:0] id);
    return {port, id};
  endfunction

  // IDs with no read outstanding. The grant in the link stage is not yet in the ID table.
  always_comb begin
    read_idle = ~read_busy_i;
    if (read_link_valid_i) begin
      read_idle[read_link_index_i] = 1'b0;
    end
  end

  // The room of a read head is worked out for each of the four ports, and the head's port only
  // picks one at the end. Its bits fan out furthest, so we keep them to the last level of the
  // grant path.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        rq_head_t head;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [NumPorts-1:0] port_stream_ok;
        logic [NumPorts-1:0] port_room_ok;
        head = head_i[cls][dir];
        for (int unsigned port = 0; port < NumPorts; port++) begin
          port_stream_ok[port] = read_idle[index_of(port_t'(port), head.id[AxiIdWidth-1:0])] &&
              stream_fit[port][head.lines_m1];
          port_room_ok[port] = port_stream_ok[port] || shared_fit[port][head.lines_m1];
        end
        if (dir == int'(DirRead)) begin
          head_status_o[cls][dir].tag_ok = read_tag_ok_i;
          head_status_o[cls][dir].room_ok = port_room_ok[head.port];
          head_status_o[cls][dir].shared_room = !port_stream_ok[head.port];
        end else begin
          head_status_o[cls][dir].tag_ok = write_tag_ok_i;
          head_status_o[cls][dir].room_ok = !head.atomic || stream_fit[head.port][0];
          head_status_o[cls][dir].shared_room = 1'b0;
        end
      end
    end
  end

  // No grant is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign ready_o = out_of_reset_q && flush_idle_i && queue_room_i;

  // Granted head
  assign grant = grant_i.valid;
  assign grant_read = grant_i.dir == DirRead;
  assign grant_port = grant_i.head.port;
  assign grant_lines = grant_read ? DebitWidth'(grant_i.head.lines_m1) + 1'b1 : DebitWidth'(1);

  // The granted head's own status tells where it goes, which keeps the late grant off the
  // table lookups
  assign grant_stream = grant_read ? !head_status_o[grant_i.cls][DirRead].shared_room :
      grant_i.head.atomic;

  assign grant_read_o = grant_read;
  assign grant_stream_o = grant_stream;
  assign grant_index_o = index_of(grant_i.head.port, grant_i.head.id[AxiIdWidth-1:0]);

  // Debits of this grant
  always_comb begin
    shared_debit = '0;
    if (grant && grant_read && !grant_stream) begin
      shared_debit = grant_lines;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_debit[port] = '0;
      used_debit[port]   = '0;
      if (grant && grant_port == port_t'(port)) begin
        if (grant_stream) begin
          stream_debit[port] = grant_lines;
        end else if (grant_read) begin
          used_debit[port] = grant_lines;
        end
      end
    end
  end

  // The counts are kept without the last grant's debit, which is held beside them and taken off
  // in the next cycle. That keeps the late grant out of the adders and the room levels.
  always_comb begin
    shared_free_now = shared_free_q - SharedCountWidth'(shared_debit_q);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_free_now[port] = stream_free_q[port] - StreamCountWidth'(stream_debit_q[port]);
      shared_used_now[port] = shared_used_q[port] + SharedCountWidth'(used_debit_q[port]);
    end
  end

  // Room returned this cycle does not depend on the grant
  always_comb begin
    shared_base = shared_free_now + SharedCountWidth'(shared_credit_i);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_base[port] = stream_free_now[port] + StreamCountWidth'(port_stream_credit_i[port]) +
          StreamCountWidth'(release_stream_credit_i[port]) +
          StreamCountWidth'(drop_credit_i[port]) + StreamCountWidth'(atomic_credit_i[port]);
      used_base[port] = shared_used_now[port] -
          SharedCountWidth'(shared_credit_i && shared_credit_port_i == port_t'(port));
    end
  end

  always_comb begin
    shared_free_d = shared_base;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_free_d[port] = stream_base[port];
      shared_used_d[port] = used_base[port];
    end
  end

  // Room levels: level k says k more lines fit. They leave out the grant of this cycle, whose
  // debit is added in front of the lookup in the next cycle instead, so the late grant only
  // loads the debit registers. The cap is compared without a subtraction, which would wrap
  // once a lowered cap falls under what a port already holds.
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
              int'(port_cap_i[port]);
        end
      end
    end
  end

  // Fit flags per port and length, with the debit of the grant in the link stage taken off.
  // The shifts bring in zeros, so a debit code above the largest debit reads as no room.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_fit[port] = LinesPerBlock'(stream_level_q[port] >> stream_debit_q[port]);
      shared_fit[port] = LinesPerBlock'(shared_level_q >> shared_debit_q) &
          LinesPerBlock'(headroom_q[port] >> used_debit_q[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_free_q  <= SharedCountWidth'(RspBufLines);
      shared_debit_q <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port]  <= StreamCountWidth'(StreamBufLines);
        stream_debit_q[port] <= '0;
        shared_used_q[port]  <= '0;
        used_debit_q[port]   <= '0;
      end
    end else begin
      shared_free_q  <= shared_free_d;
      shared_debit_q <= shared_debit;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port]  <= stream_free_d[port];
        stream_debit_q[port] <= stream_debit[port];
        shared_used_q[port]  <= shared_used_d[port];
        used_debit_q[port]   <= used_debit[port];
      end
    end
  end

  // Grant checks
  `TL_ASSERT(GrantWhenReady_A, grant_i.valid |-> ready_o)
  `TL_ASSERT(GrantTagFree_A, grant_i.valid |-> (grant_read ? read_tag_ok_i : write_tag_ok_i))
  `TL_ASSERT(
      GrantRoom_A,
      grant_i.valid && grant_read |-> grant_stream || shared_fit[grant_port][grant_i.head.lines_m1])
  `TL_ASSERT(GrantAtomicRoom_A,
             grant_i.valid && !grant_read && grant_i.head.atomic |-> stream_fit[grant_port][0])
  `TL_ASSERT(GrantIdInRange_A, grant_i.valid |-> (grant_i.head.id >> AxiIdWidth) == '0)
  `TL_ASSERT_KNOWN(ReadyKnown_A, ready_o)

  // Room by the counts themselves, independent of the levels. The cap that the levels of this
  // cycle were built against is the one of the cycle before.
`ifndef SYNTHESIS
  logic [NumPorts-1:0][$bits(port_cap_i[0])-1:0] port_cap_q;
  always_ff @(posedge clk_i) begin
    port_cap_q <= port_cap_i;
  end
`endif
  `TL_ASSERT(SharedRoomInRange_A, int'(shared_free_now) <= RspBufLines)
  `TL_ASSERT(
      GrantSharedFree_A,
      grant_i.valid && grant_read && !grant_stream |-> int'(shared_free_now) >= int'(grant_lines))
  `TL_ASSERT(
      GrantWithinCap_A,
      grant_i.valid && grant_read && !grant_stream |-> int'(shared_used_now[grant_port]) + int'(grant_lines) <= int'(port_cap_q[grant_port]))
  `TL_ASSERT(
      GrantStreamFree_A,
      grant_i.valid && grant_stream |-> int'(stream_free_now[grant_port]) >= int'(grant_lines))

  for (genvar port = 0; port < NumPorts; port++) begin : g_room_checks
    `TL_ASSERT(StreamRoomInRange_A, int'(stream_free_now[port]) <= StreamBufLines)
    `TL_ASSERT(SharedUsedInRange_A, int'(shared_used_now[port]) <= RspBufLines)
  end

  // Room accounting
  always_comb begin
    shared_total = int'(shared_free_now);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      shared_total += int'(shared_used_now[port]);
    end
  end
  `TL_ASSERT(SharedRoomConserved_A, shared_total == RspBufLines)

endmodule
