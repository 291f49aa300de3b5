// Tag ownership and per-ID release order of the tracker's tag pool, at two tags and two IDs

`include "tl_assert.svh"

module chain_props #(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  localparam int unsigned NumTags = 2;
  localparam int unsigned IndexWidth = 1;
  localparam int unsigned InfoWidth = 1;
  localparam int unsigned TagWidth = $clog2(NumTags);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Reset in the first cycle
  logic initialized_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      `TL_ASSUME_IMM(StartInReset_M, !rst_ni)
    end
  end

  logic tag_ok;
  logic link_valid;
  index_t link_index;
  tag_t link_tag;
  logic [NumTags-1:0] releasable;
  logic [NumTags-1:0] flushed;
  logic [NumTags-1:0] alloc;
  logic [NumTags-1:0] arrived;
  logic [InfoWidth-1:0] info[NumTags];
  logic [NumTags-1:0] has_next;
  tag_t next[NumTags];

  // Harness view of every tag: owned since its link, its ID, taken for release
  logic [NumTags-1:0] live_q;
  logic [NumTags-1:0] taken_q;
  // passed_q[a]: the release engine has made the successor of taken tag a the head
  logic [NumTags-1:0] passed_q;
  logic [NumTags-1:0] done_q;
  index_t tag_index_q[NumTags];
  // older_q[a][b]: tag a was linked before tag b and both are still live
  logic [NumTags-1:0][NumTags-1:0] older_q;

  // Environment: the scheduler grants only with a free tag and never while a flush is marked;
  // responses arrive and complete once per tag, a release takes only releasable tags and
  // retires only what it took, oldest of its ID first, as the port hands responses out in
  // the order they were taken
  logic grant_valid;
  index_t grant_index;
  logic arrive_valid;
  tag_t arrive_tag;
  logic done_valid;
  tag_t done_tag;
  logic mark;
  logic take_valid;
  tag_t take_tag;
  logic retire_valid;
  tag_t retire_tag;
  index_t retire_index;
  logic pass_valid;
  tag_t pass_from;
  tag_t pass_tag;
  logic [NumTags-1:0] older_live;

  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      older_live[tag] = 1'b0;
      for (int unsigned other = 0; other < NumTags; other++) begin
        if (live_q[other] && older_q[other][tag] && (tag_index_q[other] == tag_index_q[tag])) begin
          older_live[tag] = 1'b1;
        end
      end
    end
  end

  assign mark = stim_i[0] && stim_i[1] && stim_i[2] && !link_valid;
  assign grant_valid = stim_i[3] && tag_ok && !mark;
  assign grant_index = stim_i[4+:IndexWidth];
  assign arrive_tag = stim_i[8+:TagWidth];
  assign arrive_valid = stim_i[6] && alloc[arrive_tag] && !arrived[arrive_tag] && !mark;
  assign done_tag = stim_i[12+:TagWidth];
  assign done_valid   = stim_i[7] && alloc[done_tag] && arrived[done_tag] && !done_q[done_tag] &&
      !mark &&
      !(arrive_valid && (arrive_tag == done_tag));
  assign take_tag = stim_i[16+:TagWidth];
  assign take_valid = stim_i[10] && releasable[take_tag] && !taken_q[take_tag];
  assign retire_tag = stim_i[20+:TagWidth];
  assign retire_valid = stim_i[11] && taken_q[retire_tag] && !older_live[retire_tag] &&
      !(take_valid && (take_tag == retire_tag));
  assign retire_index = tag_index_q[retire_tag];

  // The release engine passes the head on to the successor of a tag it took, once
  assign pass_from = stim_i[25+:TagWidth];
  assign pass_tag = next[pass_from];
  assign pass_valid = stim_i[24] && taken_q[pass_from] && has_next[pass_from] &&
      !passed_q[pass_from] && !(retire_valid && (retire_tag == pass_from));

  // verilator lint_off PINCONNECTEMPTY
  tl_tracker_chain #(
      .NumTags   (NumTags),
      .IndexWidth(IndexWidth),
      .InfoWidth (InfoWidth)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid),
      .grant_index_i (grant_index),
      .grant_info_i  ('0),
      .tag_ok_o      (tag_ok),
      .busy_o        (),
      .link_valid_o  (link_valid),
      .link_index_o  (link_index),
      .link_tag_o    (link_tag),
      .arrive_valid_i(arrive_valid),
      .arrive_tag_i  (arrive_tag),
      .done_valid_i  (done_valid),
      .done_tag_i    (done_tag),
      .mark_i        (mark),
      .take_valid_i  (take_valid),
      .take_tag_i    (take_tag),
      .pass_valid_i  (pass_valid),
      .pass_tag_i    (pass_tag),
      .retire_valid_i(retire_valid),
      .retire_tag_i  (retire_tag),
      .retire_index_i(retire_index),
      .releasable_o  (releasable),
      .flushed_o     (flushed),
      .alloc_o       (alloc),
      .arrived_o     (arrived),
      .done_o        (),
      .has_next_o    (has_next),
      .next_o        (next),
      .info_o        (info)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      taken_q <= '0;
      passed_q <= '0;
      done_q  <= '0;
      older_q <= '0;
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        tag_index_q[tag] <= '0;
      end
    end else begin
      if (mark) begin
        done_q <= done_q | (live_q & ~arrived);
      end
      if (done_valid) begin
        done_q[done_tag] <= 1'b1;
      end
      if (take_valid) begin
        taken_q[take_tag] <= 1'b1;
      end
      if (pass_valid) begin
        passed_q[pass_from] <= 1'b1;
      end
      if (retire_valid) begin
        live_q[retire_tag]  <= 1'b0;
        taken_q[retire_tag] <= 1'b0;
        passed_q[retire_tag] <= 1'b0;
        done_q[retire_tag]  <= 1'b0;
        for (int unsigned tag = 0; tag < NumTags; tag++) begin
          older_q[retire_tag][tag] <= 1'b0;
          older_q[tag][retire_tag] <= 1'b0;
        end
      end
      if (link_valid) begin
        live_q[link_tag]      <= 1'b1;
        done_q[link_tag]      <= 1'b0;
        tag_index_q[link_tag] <= link_index;
        for (int unsigned tag = 0; tag < NumTags; tag++) begin
          older_q[tag][link_tag] <= live_q[tag] && !(retire_valid && (tag_t'(tag) == retire_tag));
          older_q[link_tag][tag] <= 1'b0;
        end
      end
    end
  end

  // A tag is linked only while free. A tag is releasable only when every older live tag of its
  // ID has been taken for release and its response is complete, so no response leaves early or
  // out of ID order (the port's release list keeps the order from the take on). It is releasable
  // whenever every older live tag of its ID was taken and passed the head on, or there is none,
  // so no response is lost.
  logic fresh_link;
  logic [NumTags-1:0] older_untaken;
  logic [NumTags-1:0] older_unpassed;
  logic release_in_order;
  logic release_not_lost;
  logic alloc_matches;

  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      older_untaken[tag]  = 1'b0;
      older_unpassed[tag] = 1'b0;
      for (int unsigned other = 0; other < NumTags; other++) begin
        if (live_q[other] && older_q[other][tag] && (tag_index_q[other] == tag_index_q[tag])) begin
          if (!taken_q[other]) older_untaken[tag] = 1'b1;
          if (!passed_q[other]) older_unpassed[tag] = 1'b1;
        end
      end
    end
  end

  assign fresh_link       = !link_valid || (!alloc[link_tag] && !live_q[link_tag]);
  assign release_in_order = (releasable & ~(live_q & ~older_untaken & done_q & ~taken_q)) == '0;
  assign release_not_lost = ((live_q & ~older_unpassed & done_q & ~taken_q) & ~releasable) == '0;
  assign alloc_matches    = alloc == live_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(FreshTagLinked_A, fresh_link)
      `TL_ASSERT_IMM(ReleaseInIdOrder_A, release_in_order)
      `TL_ASSERT_IMM(ReleaseNotLost_A, release_not_lost)
      `TL_ASSERT_IMM(AllocMatchesOwners_A, alloc_matches)
    end
  end

  `TL_ASSERT(FreshTagLinked_C, fresh_link)
  `TL_ASSERT(ReleaseInIdOrder_C, release_in_order)
  `TL_ASSERT(ReleaseNotLost_C, release_not_lost)
  `TL_ASSERT(AllocMatchesOwners_C, alloc_matches)

  assign progress_o = retire_valid;

  logic unused_outputs;
  always_comb begin
    unused_outputs = ^flushed;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      unused_outputs ^= ^info[tag];
    end
  end

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:25+TagWidth];

endmodule
