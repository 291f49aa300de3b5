// AXI4 slave port of the requester. A burst is taken on AW or AR only once the request queue has
// reserved its header entries and blocks, and is then cut into sub-requests of at most 256 bytes
// that use that reservation, with W beats following into the blocks' lines. Local errors are
// answered here once every older request of their ID is done. Per ID we count started bursts,
// so that a class change can't reorder an ID and atomics run alone on their ID.

`include "tl_assert.svh"

module tl_ingress
  import tl_pkg::*;
  import tl_ingress_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4,
    // Names the instance only
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PortIndex  = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_ingress_t cfg_i,

    // AXI4 slave with AWATOP
    input  logic                          s_awvalid_i,
    output logic                          s_awready_o,
    input  logic      [   AxiIdWidth-1:0] s_awid_i,
    input  addr_t                         s_awaddr_i,
    input  axi_len_t                      s_awlen_i,
    input  axi_size_t                     s_awsize_i,
    input  logic      [AxiBurstWidth-1:0] s_awburst_i,
    input  axi_prot_t                     s_awprot_i,
    input  axi_qos_t                      s_awqos_i,
    input  axi_atop_t                     s_awatop_i,
    input  logic                          s_wvalid_i,
    output logic                          s_wready_o,
    input  line_t                         s_wdata_i,
    input  strb_t                         s_wstrb_i,
    input  logic                          s_wlast_i,
    output logic                          s_bvalid_o,
    input  logic                          s_bready_i,
    output logic      [   AxiIdWidth-1:0] s_bid_o,
    output logic      [ AxiRespWidth-1:0] s_bresp_o,
    input  logic                          s_arvalid_i,
    output logic                          s_arready_o,
    input  logic      [   AxiIdWidth-1:0] s_arid_i,
    input  addr_t                         s_araddr_i,
    input  axi_len_t                      s_arlen_i,
    input  axi_size_t                     s_arsize_i,
    input  logic      [AxiBurstWidth-1:0] s_arburst_i,
    input  axi_prot_t                     s_arprot_i,
    input  axi_qos_t                      s_arqos_i,
    output logic                          s_rvalid_o,
    input  logic                          s_rready_i,
    output logic      [   AxiIdWidth-1:0] s_rid_o,
    output line_t                         s_rdata_o,
    output logic      [ AxiRespWidth-1:0] s_rresp_o,
    output logic                          s_rlast_o,

    // Sub-requests to the request queue. The queue offers one header entry
    // and one block to whichever port it makes ready.
    output logic      rq_req_valid_o,
    input  logic      rq_req_ready_i,
    output rq_req_t   rq_req_o,
    input  rq_entry_t rq_alloc_entry_i,
    input  rq_block_t rq_alloc_block_i,
    output logic      rq_wdata_valid_o,
    input  logic      rq_wdata_ready_i,
    output rq_wdata_t rq_wdata_o,

    // Space reservations, per direction
    output rq_rsv_t [1:0] rsv_o,
    input  logic    [1:0] rsv_open_i,
    input  logic    [1:0] rsv_grant_i,

    // Responses from the tracker
    input  logic     rd_line_valid_i,
    output logic     rd_line_ready_o,
    input  rd_line_t rd_line_i,
    input  logic     wr_done_valid_i,
    output logic     wr_done_ready_o,
    input  wr_done_t wr_done_i,

    output ingress_status_t status_o
);

  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned CountWidth = RqEntryWidth + 1;
  localparam int unsigned WdescCountWidth = $clog2(WdescDepth + 1);

  typedef logic [AxiIdWidth-1:0] id_t;
  typedef logic [CountWidth-1:0] count_t;

  // No channel takes a transfer before the first clock edge after reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Address and write data channels
  // ---------------------------------------------------------------------------------------------

  logic aw_ready;
  axi_ax_t aw;
  logic ar_ready;
  axi_ax_t ar;
  logic w_valid;
  logic w_ready;

  assign aw = '{
          id: axi_id_t'(s_awid_i),
          addr: s_awaddr_i,
          len: s_awlen_i,
          size: s_awsize_i,
          burst: s_awburst_i,
          prot: s_awprot_i,
          qos: s_awqos_i,
          atop: s_awatop_i
      };
  assign ar = '{
          id: axi_id_t'(s_arid_i),
          addr: s_araddr_i,
          len: s_arlen_i,
          size: s_arsize_i,
          burst: s_arburst_i,
          prot: s_arprot_i,
          qos: s_arqos_i,
          atop: '0
      };

  // AW and AR are ready on registers alone: the queue's not-full flags and the reservation
  // grants, which the request queue registers
  logic [1:0] ax_valid;
  logic [1:0] ax_may_take;
  logic [1:0] ax_accept;
  logic [1:0] held_q;

  assign ax_valid[DirWrite] = s_awvalid_i && running_q;
  assign ax_valid[DirRead] = s_arvalid_i && running_q;
  assign ax_may_take = rsv_open_i | rsv_grant_i | held_q;
  assign s_awready_o = aw_ready && running_q && ax_may_take[DirWrite];
  assign s_arready_o = ar_ready && running_q && ax_may_take[DirRead];
  assign ax_accept[DirWrite] = s_awvalid_i && s_awready_o;
  assign ax_accept[DirRead] = s_arvalid_i && s_arready_o;

  // W into the write data path
  assign w_valid = s_wvalid_i && running_q;
  assign s_wready_o = w_ready && running_q;

  // ---------------------------------------------------------------------------------------------
  // Splitters
  // ---------------------------------------------------------------------------------------------

  class_t [1:0] ax_cls;
  rsv_count_t [1:0] ax_count;
  logic [1:0][1:0] queued_valid;
  // Only the AR queue's bursts and the AW queue's atomics are ordered against each other
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][1:0] queued_any;
  logic [1:0][1:0] queued_atomic;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_id_t [1:0][1:0] queued_id;
  class_t [1:0][1:0] queued_cls;
  logic aw_head_valid;
  // The splitters use the address fields of their heads, we look at the ID and the checks
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t aw_head;
  logic aw_can_start;
  logic aw_start;
  logic aw_drop;
  logic aw_piece_valid;
  rq_req_t aw_piece;
  logic aw_take;
  logic ar_head_valid;
  burst_t ar_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_can_start;
  logic ar_start;
  logic ar_drop;
  logic ar_piece_valid;
  rq_req_t ar_piece;
  logic ar_take;

  tl_ingress_split #(
      .IsWrite(1'b1)
  ) u_aw_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .ax_valid_i     (ax_valid[DirWrite] && ax_may_take[DirWrite]),
      .ax_ready_o     (aw_ready),
      .ax_i           (aw),
      .ax_cls_i       (ax_cls[DirWrite]),
      .ax_count_o     (ax_count[DirWrite]),
      .head_valid_o   (aw_head_valid),
      .head_o         (aw_head),
      .queued_any_o   (queued_any[DirWrite]),
      .queued_valid_o (queued_valid[DirWrite]),
      .queued_atomic_o(queued_atomic[DirWrite]),
      .queued_id_o    (queued_id[DirWrite]),
      .queued_cls_o   (queued_cls[DirWrite]),
      .can_start_o    (aw_can_start),
      .start_i        (aw_start),
      .drop_i         (aw_drop),
      .piece_valid_o  (aw_piece_valid),
      .piece_o        (aw_piece),
      .piece_take_i   (aw_take)
  );

  tl_ingress_split #(
      .IsWrite(1'b0)
  ) u_ar_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .ax_valid_i     (ax_valid[DirRead] && ax_may_take[DirRead]),
      .ax_ready_o     (ar_ready),
      .ax_i           (ar),
      .ax_cls_i       (ax_cls[DirRead]),
      .ax_count_o     (ax_count[DirRead]),
      .head_valid_o   (ar_head_valid),
      .head_o         (ar_head),
      .queued_any_o   (queued_any[DirRead]),
      .queued_valid_o (queued_valid[DirRead]),
      .queued_atomic_o(queued_atomic[DirRead]),
      .queued_id_o    (queued_id[DirRead]),
      .queued_cls_o   (queued_cls[DirRead]),
      .can_start_o    (ar_can_start),
      .start_i        (ar_start),
      .drop_i         (ar_drop),
      .piece_valid_o  (ar_piece_valid),
      .piece_o        (ar_piece),
      .piece_take_i   (ar_take)
  );

  // ---------------------------------------------------------------------------------------------
  // Per-ID state
  // ---------------------------------------------------------------------------------------------

  // Bursts started and not yet answered, per direction and ID, and the class they went to.
  // Atomics and local errors are tracked apart from these counts.
  count_t [1:0][NumIds-1:0] pending_q;
  class_t [1:0][NumIds-1:0] pending_cls_q;
  logic [NumIds-1:0] atomic_wait_b_q;
  logic [NumIds-1:0] atomic_wait_r_q;
  logic [1:0] error_busy_q;
  id_t [1:0] error_id_q;
  logic read_end;
  logic read_end_local;
  logic read_end_atomic;
  // IDs come back at the block's full width, with the upper bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  axi_id_t read_end_id;
  logic write_end;
  logic write_end_local;
  logic write_end_atomic;
  axi_id_t write_end_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic local_read_busy;
  id_t aw_id;
  id_t ar_id;
  logic aw_id_clear;
  logic ar_id_clear;
  logic aw_error;
  logic ar_error;
  logic aw_atomic_leave;
  logic aw_needs_read;
  logic wdesc_room;
  logic aw_piece_idle;

  function automatic logic id_blocked(id_t id, logic [NumIds-1:0] wait_b, logic [NumIds-1:0] wait_r,
                                      logic [1:0] error_busy, id_t [1:0] error_id);
    return wait_b[id] || wait_r[id] || (error_busy[DirRead] && error_id[DirRead] == id) ||
        (error_busy[DirWrite] && error_id[DirWrite] == id);
  endfunction

  assign aw_id = aw_head.id[AxiIdWidth-1:0];
  assign ar_id = ar_head.id[AxiIdWidth-1:0];
  assign aw_id_clear = !id_blocked(
      aw_id, atomic_wait_b_q, atomic_wait_r_q, error_busy_q, error_id_q
  );
  assign ar_id_clear = !id_blocked(
      ar_id, atomic_wait_b_q, atomic_wait_r_q, error_busy_q, error_id_q
  );
  assign aw_error = aw_head.error != RespOkay;
  assign ar_error = ar_head.error != RespOkay;
  assign aw_needs_read = aw_head.atomic && aw_head.atomic_read;

  // Reads against atomics. AW and AR keep no common order, so for every read in the AR queue we
  // count the atomics of its ID that AW took before it and still holds. A read waits while its
  // count is not zero. A queued read of an atomic's ID with a zero count is older than the
  // atomic, which waits for it. A read taken in the same cycle as an atomic counts as the older.
  // The counts are kept newest first, as the splitter lists its queue.
  typedef logic [1:0] ahead_t;

  ahead_t [1:0] ar_ahead_q;
  ahead_t [1:0] ar_ahead_d;
  logic ar_behind_atomic;
  logic aw_behind_read;

  // The AW head is the older entry when both are queued. An atomic leaving it in the cycle a read
  // is taken is not counted for that read.
  always_comb begin
    ahead_t fresh;
    fresh = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      logic leaving;
      leaving = aw_atomic_leave && (queued_any[DirWrite][1] == (i == 1));
      if (queued_atomic[DirWrite][i] && !leaving &&
          queued_id[DirWrite][i] == axi_id_t'(s_arid_i)) begin
        fresh = fresh + 1'b1;
      end
    end

    // The atomic leaving the AW head is the oldest of its ID there
    ar_ahead_d = ar_ahead_q;
    for (int unsigned i = 0; i < 2; i++) begin
      if (aw_atomic_leave && ar_ahead_q[i] != '0 &&
          queued_id[DirRead][i][AxiIdWidth-1:0] == aw_id) begin
        ar_ahead_d[i] = ar_ahead_q[i] - 1'b1;
      end
    end
    if (ax_accept[DirRead]) begin
      ar_ahead_d[1] = ar_ahead_d[0];
      ar_ahead_d[0] = fresh;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ahead_q <= '0;
    end else begin
      ar_ahead_q <= ar_ahead_d;
    end
  end

  assign ar_behind_atomic = queued_any[DirRead][1] ? (ar_ahead_q[1] != '0) :
      (ar_ahead_q[0] != '0);

  always_comb begin
    aw_behind_read = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (queued_any[DirRead][i] && ar_ahead_q[i] == '0 &&
          queued_id[DirRead][i][AxiIdWidth-1:0] == aw_id) begin
        aw_behind_read = 1'b1;
      end
    end
  end

  // An atomic, or a refused write, waits until nothing older of its ID is left
  always_comb begin
    logic aw_ready_to_go;
    logic aw_id_idle;
    aw_ready_to_go = aw_head_valid && aw_can_start && aw_id_clear;
    aw_id_idle = (pending_q[DirWrite][aw_id] == '0) &&
        (!aw_head.atomic || (pending_q[DirRead][aw_id] == '0 && !aw_behind_read));
    aw_start = 1'b0;
    aw_drop = 1'b0;
    if (aw_ready_to_go) begin
      if (!aw_error) begin
        aw_start = !aw_head.atomic || aw_id_idle;
      end else begin
        aw_drop = aw_id_idle && !error_busy_q[DirWrite] && aw_piece_idle && wdesc_room &&
            (!aw_needs_read || (!error_busy_q[DirRead] && !local_read_busy));
      end
    end
  end

  assign aw_atomic_leave = (aw_start || aw_drop) && aw_head.atomic;

  always_comb begin
    logic ar_ready_to_go;
    ar_ready_to_go = ar_head_valid && ar_can_start && ar_id_clear && !ar_behind_atomic;
    ar_start = ar_ready_to_go && !ar_error;
    ar_drop = ar_ready_to_go && ar_error && (pending_q[DirRead][ar_id] == '0) &&
        !error_busy_q[DirRead] && !local_read_busy && !(aw_drop && aw_needs_read);
  end

  // A burst joins the class of the older bursts of its ID and direction while any is left, and
  // the class is kept from the first cycle the burst is seen. Older bursts that wait in the queue
  // ahead of the splitter are not counted yet, so they are looked up there. All older bursts
  // left of one ID share one class.
  logic [1:0] seen_q;
  logic [1:0] taken_q;
  class_t [1:0] rsv_cls_q;
  rsv_count_t [1:0] rsv_count_q;
  id_t [1:0] ax_id;
  axi_qos_t [1:0] ax_qos;

  assign ax_id[DirWrite]  = s_awid_i;
  assign ax_id[DirRead]   = s_arid_i;
  assign ax_qos[DirWrite] = s_awqos_i;
  assign ax_qos[DirRead]  = s_arqos_i;

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      class_t fresh;
      fresh = (pending_q[d][ax_id[d]] != '0) ? pending_cls_q[d][ax_id[d]] :
          cfg_i.class_map[ax_qos[d]];
      for (int unsigned i = 0; i < 2; i++) begin
        if (queued_valid[d][i] && (queued_id[d][i] == axi_id_t'(ax_id[d]))) begin
          fresh = queued_cls[d][i];
        end
      end
      ax_cls[d] = seen_q[d] ? rsv_cls_q[d] : fresh;
    end
  end

  // A burst taken on an open grant is reported as taken for the queue to charge. One taken on
  // its own grant was charged at the grant, and one the port could not take at once holds its
  // grant until it can.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      held_q      <= '0;
      taken_q     <= '0;
      rsv_cls_q   <= '0;
      rsv_count_q <= '0;
    end else begin
      for (int unsigned d = 0; d < 2; d++) begin
        taken_q[d] <= ax_accept[d] && !rsv_grant_i[d] && !held_q[d];
        if (ax_accept[d]) begin
          seen_q[d]      <= 1'b0;
          held_q[d]      <= 1'b0;
          rsv_cls_q[d]   <= ax_cls[d];
          rsv_count_q[d] <= ax_count[d];
        end else begin
          if (ax_valid[d] && !seen_q[d]) begin
            seen_q[d]      <= 1'b1;
            rsv_cls_q[d]   <= ax_cls[d];
            rsv_count_q[d] <= ax_count[d];
          end
          if (rsv_grant_i[d]) begin
            held_q[d] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      rsv_o[d] = '{
          offer: seen_q[d] && !held_q[d],
          taken: taken_q[d],
          cls: rsv_cls_q[d],
          count: rsv_count_q[d]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_cls_q   <= '0;
      atomic_wait_b_q <= '0;
      atomic_wait_r_q <= '0;
      error_busy_q    <= '0;
      error_id_q      <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        logic read_up;
        logic read_down;
        logic write_up;
        logic write_down;
        read_up = ar_start && (ar_id == id_t'(i));
        read_down = read_end && !read_end_local && !read_end_atomic &&
            (read_end_id[AxiIdWidth-1:0] == id_t'(i));
        write_up = aw_start && !aw_head.atomic && (aw_id == id_t'(i));
        write_down = write_end && !write_end_local && !write_end_atomic &&
            (write_end_id[AxiIdWidth-1:0] == id_t'(i));
        if (read_up && !read_down) begin
          pending_q[DirRead][i] <= pending_q[DirRead][i] + 1'b1;
        end else if (read_down && !read_up) begin
          pending_q[DirRead][i] <= pending_q[DirRead][i] - 1'b1;
        end
        if (write_up && !write_down) begin
          pending_q[DirWrite][i] <= pending_q[DirWrite][i] + 1'b1;
        end else if (write_down && !write_up) begin
          pending_q[DirWrite][i] <= pending_q[DirWrite][i] - 1'b1;
        end
      end
      if (ar_start) begin
        pending_cls_q[DirRead][ar_id] <= ar_head.cls;
      end
      if (aw_start && !aw_head.atomic) begin
        pending_cls_q[DirWrite][aw_id] <= aw_head.cls;
      end

      // Atomics
      if (aw_start && aw_head.atomic) begin
        atomic_wait_b_q[aw_id] <= 1'b1;
        atomic_wait_r_q[aw_id] <= aw_head.atomic_read;
      end
      if (write_end && !write_end_local && write_end_atomic) begin
        atomic_wait_b_q[write_end_id[AxiIdWidth-1:0]] <= 1'b0;
      end
      if (read_end && !read_end_local && read_end_atomic) begin
        atomic_wait_r_q[read_end_id[AxiIdWidth-1:0]] <= 1'b0;
      end

      // Local errors
      if (aw_drop) begin
        error_busy_q[DirWrite] <= 1'b1;
        error_id_q[DirWrite]   <= aw_id;
      end else if (write_end && write_end_local) begin
        error_busy_q[DirWrite] <= 1'b0;
      end
      if (ar_drop || (aw_drop && aw_needs_read)) begin
        error_busy_q[DirRead] <= 1'b1;
        error_id_q[DirRead]   <= ar_drop ? ar_id : aw_id;
      end else if (read_end && read_end_local) begin
        error_busy_q[DirRead] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pieces to the request queue
  // ---------------------------------------------------------------------------------------------

  logic out_ready;
  logic out_valid;
  rq_req_t out_req;
  logic prefer_write_q;
  logic aw_offer;
  logic pick_write;
  logic [1:0] aw_in_flight_q;
  logic accept;
  logic accept_write;
  logic wdesc_push;
  logic wdesc_in_ready;
  wdesc_t wdesc_in;
  logic wdesc_valid;
  logic wdesc_ready;
  wdesc_t wdesc;
  logic [WdescCountWidth-1:0] wdesc_count;

  // Write pieces wait for room to note their W beats
  assign wdesc_room = (int'(wdesc_count) + int'(aw_in_flight_q)) < WdescDepth;
  assign aw_offer = aw_piece_valid && wdesc_room;
  assign pick_write = aw_offer && (!ar_piece_valid || prefer_write_q);
  assign aw_take = pick_write && out_ready;
  assign ar_take = ar_piece_valid && !pick_write && out_ready;
  assign aw_piece_idle = (aw_in_flight_q == '0) && !aw_take;

  tl_spill #(
      .T(rq_req_t)
  ) u_req_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_offer || ar_piece_valid),
      .in_ready_o (out_ready),
      .in_data_i  (pick_write ? aw_piece : ar_piece),
      .out_valid_o(out_valid),
      .out_ready_i(rq_req_ready_i),
      .out_data_o (out_req)
  );

  assign rq_req_valid_o = out_valid;
  assign rq_req_o = out_req;
  assign accept = out_valid && rq_req_ready_i;
  assign accept_write = accept && (out_req.dir == DirWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      aw_in_flight_q <= '0;
    end else begin
      if (aw_take || ar_take) begin
        prefer_write_q <= !pick_write;
      end
      if (aw_take && !accept_write) begin
        aw_in_flight_q <= aw_in_flight_q + 1'b1;
      end else if (accept_write && !aw_take) begin
        aw_in_flight_q <= aw_in_flight_q - 1'b1;
      end
    end
  end

  // W beat placement for every accepted write piece, and a drop for every refused write
  always_comb begin
    block_offset_t first_byte;
    block_offset_t atomic_mask;
    first_byte = out_req.addr[BlockOffsetWidth-1:0];
    atomic_mask = block_offset_t'((1 << out_req.size) - 1);
    wdesc_in = '{
        drop: 1'b0,
        id: out_req.id,
        error: RespOkay,
        entry: rq_alloc_entry_i,
        block: rq_alloc_block_i,
        cls: out_req.cls,
        first_byte: first_byte,
        last_byte: first_byte + out_req.bytes_m1,
        size: out_req.size,
        beats_m1: out_req.piece.beats_m1
    };
    // The outbound data of an atomic fills its aligned container, also for a wrapped compare
    if (out_req.atomic) begin
      wdesc_in.first_byte = first_byte & ~atomic_mask;
      wdesc_in.last_byte  = first_byte | atomic_mask;
    end
    if (aw_drop) begin
      wdesc_in = '0;
      wdesc_in.drop = 1'b1;
      wdesc_in.id = aw_head.id;
      wdesc_in.error = aw_head.error;
    end
  end

  assign wdesc_push = accept_write || aw_drop;

  tl_fifo #(
      .T    (wdesc_t),
      .Depth(WdescDepth)
  ) u_wdesc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wdesc_push),
      .in_ready_o (wdesc_in_ready),
      .in_data_i  (wdesc_in),
      .out_valid_o(wdesc_valid),
      .out_ready_i(wdesc_ready),
      .out_data_o (wdesc),
      .count_o    (wdesc_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Write data and responses
  // ---------------------------------------------------------------------------------------------

  logic refused_valid;
  logic refused_ready;
  local_write_t refused;

  tl_ingress_wdata u_wdata (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (wdesc_valid),
      .desc_ready_o   (wdesc_ready),
      .desc_i         (wdesc),
      .w_valid_i      (w_valid),
      .w_ready_o      (w_ready),
      .w_data_i       (s_wdata_i),
      .w_strb_i       (s_wstrb_i),
      .w_last_i       (s_wlast_i),
      .line_valid_o   (rq_wdata_valid_o),
      .line_ready_i   (rq_wdata_ready_i),
      .line_o         (rq_wdata_o),
      .refused_valid_o(refused_valid),
      .refused_ready_i(refused_ready),
      .refused_o      (refused)
  );

  local_read_t local_read;

  assign local_read = ar_drop ?
      '{id: ar_head.id, len: ar_head.len, resp: ar_head.error} :
      '{id: aw_head.id, len: '0, resp: aw_head.error};

  tl_ingress_rsp #(
      .AxiIdWidth(AxiIdWidth)
  ) u_rsp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_line_valid_i    (rd_line_valid_i),
      .rd_line_ready_o    (rd_line_ready_o),
      .rd_line_i          (rd_line_i),
      .wr_done_valid_i    (wr_done_valid_i),
      .wr_done_ready_o    (wr_done_ready_o),
      .wr_done_i          (wr_done_i),
      .local_read_start_i (ar_drop || (aw_drop && aw_needs_read)),
      .local_read_i       (local_read),
      .local_read_busy_o  (local_read_busy),
      .local_write_valid_i(refused_valid),
      .local_write_ready_o(refused_ready),
      .local_write_i      (refused),
      .read_end_o         (read_end),
      .read_end_local_o   (read_end_local),
      .read_end_atomic_o  (read_end_atomic),
      .read_end_id_o      (read_end_id),
      .write_end_o        (write_end),
      .write_end_local_o  (write_end_local),
      .write_end_atomic_o (write_end_atomic),
      .write_end_id_o     (write_end_id),
      .s_rvalid_o         (s_rvalid_o),
      .s_rready_i         (s_rready_i),
      .s_rid_o            (s_rid_o),
      .s_rdata_o          (s_rdata_o),
      .s_rresp_o          (s_rresp_o),
      .s_rlast_o          (s_rlast_o),
      .s_bvalid_o         (s_bvalid_o),
      .s_bready_i         (s_bready_i),
      .s_bid_o            (s_bid_o),
      .s_bresp_o          (s_bresp_o)
  );

  // Events to the counters, a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o.local_errors <= 2'(aw_drop) + 2'(ar_drop);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  `TL_ASSERT_INIT(IdWidthFits_A, AxiIdWidth <= MaxAxiIdWidth)
  `TL_ASSERT(ReqHeld_A, rq_req_valid_o && !rq_req_ready_i |=> rq_req_valid_o && $stable(rq_req_o))
  `TL_ASSERT(WdescNoOverflow_A, wdesc_push |-> wdesc_in_ready)
  `TL_ASSERT(OneWdescPush_A, !(accept_write && aw_drop))
  `TL_ASSERT(InFlightBounded_A, aw_in_flight_q <= 2'd2)
  `TL_ASSERT(NoAcceptInReset_A, !running_q |-> !s_awready_o && !s_arready_o && !s_wready_o)
  `TL_ASSERT(
      ReadEndPending_A,
      read_end && !read_end_local && !read_end_atomic |-> pending_q[DirRead][read_end_id[AxiIdWidth-1:0]] != '0)
  `TL_ASSERT(
      WriteEndPending_A,
      write_end && !write_end_local && !write_end_atomic |-> pending_q[DirWrite][write_end_id[AxiIdWidth-1:0]] != '0)
  `TL_ASSERT(
      AtomicAlone_A,
      aw_start && aw_head.atomic |-> pending_q[DirRead][aw_id] == '0 && pending_q[DirWrite][aw_id] == '0)
  `TL_ASSERT(AtomicNotWithRead_A, aw_atomic_leave |-> !((ar_start || ar_drop) && ar_id == aw_id))
  `TL_ASSERT(AheadBounded_A, ar_ahead_q[0] <= 2'd2 && ar_ahead_q[1] <= 2'd2)

  // Reservations: a grant comes only for a burst that waits and is never doubled, and the
  // master holds what it offers until it is taken
  `TL_ASSERT(GrantForOffer_A, (rsv_grant_i & ~(seen_q & ~held_q)) == '0)
  `TL_ASSERT(HeldSeen_A, (held_q & ~seen_q) == '0)
  `TL_ASSERT(AwHeld_A, s_awvalid_i && !s_awready_o |=> s_awvalid_i && $stable(aw))
  `TL_ASSERT(ArHeld_A, s_arvalid_i && !s_arready_o |=> s_arvalid_i && $stable(ar))

endmodule
