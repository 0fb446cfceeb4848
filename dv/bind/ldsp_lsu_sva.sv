// Bound checks for the load-store unit and its store buffer.
module ldsp_lsu_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cm_squash,
    input logic        ls_hold_e1,
    input logic [ 4:0] ls_hold_copies,    // issue, scalar, vmac, valu, errctl
    input logic        hold_next,
    input logic        next_blocked,
    input logic        ls_core_req_r,
    input logic        dt_core_win_r,
    input logic        ls_v_e1,
    input logic        ls_alloc_e1,
    input logic        ls_read_e1,
    input logic [ 7:0] ls_overlap_e1,
    input logic        ls_core_req_e1,
    input logic [15:0] ls_core_bank_e1,
    input logic        dt_core_gnt_e1,
    input logic        alloc_e1,
    input logic        ls_st_commit,
    input logic        ls_drn_req,
    input logic [15:0] ls_drn_bank,
    input logic        dt_drn_gnt,
    input logic        stbuf_full,
    input logic        stbuf_drained,
    input logic        stbuf_head_ready,
    input logic [ 3:0] stbuf_tail,
    input logic [ 3:0] stbuf_commit,
    input logic [ 3:0] stbuf_head,
    input logic [ 7:0] stbuf_valid,
    input logic [ 7:0] stbuf_committed,
    input logic        stbuf_drop,
    input logic        ls_sb_err_ev,
    input logic        ls_sb_err_ue,
    input logic [ 2:0] ls_sb_err_idx
);

  localparam int ENTRIES = 8;
  // A committed head turns urgent after 8 waiting cycles and then ranks above
  // the core, so a wait this long means the drain is blocked for good.
  localparam int DRAIN_BOUND = 32;

  // Committed entries must form one run that starts at the head.
  function automatic bit committed_run(input logic [7:0] committed, input logic [3:0] head);
    bit seen_gap = 0;
    for (int k = 0; k < ENTRIES; k++) begin
      int index = (head + k) % ENTRIES;
      if (!committed[index]) seen_gap = 1;
      else if (seen_gap) return 0;
    end
    return 1;
  endfunction

  wire [3:0] occupancy = stbuf_tail - stbuf_head;

  // NO OVERFLOW
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_e1 |-> !stbuf_full);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= ENTRIES);

  a_valid_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(stbuf_valid) == occupancy);

  // IN-ORDER COMMIT AND DRAIN
  a_commit_marks_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_st_commit |-> stbuf_valid[stbuf_commit[2:0]] && !stbuf_committed[stbuf_commit[2:0]]);

  a_committed_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) committed_run(stbuf_committed, stbuf_head));

  a_drain_only_committed_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_drn_req |-> stbuf_valid[stbuf_head[2:0]] && stbuf_committed[stbuf_head[2:0]]);

  a_drain_advances_head :
  assert property (@(posedge clk) disable iff (!rst_n) stbuf_drained |=> stbuf_head == $past(
      stbuf_head
  ) + 4'd1);

  a_head_moves_only_on_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !stbuf_drained |=> stbuf_head == $past(
      stbuf_head
  ));

  // An access held on an overlap requests no banks, so it cannot keep the
  // entry it waits for from draining.
  a_committed_head_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    stbuf_head_ready |-> ##[0:DRAIN_BOUND] stbuf_drained);

  // A waiting head whose address and mask word turns uncorrectable is dropped,
  // and that alone withdraws the request before a grant.
  a_drain_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_drn_req && !dt_drn_gnt |=> stbuf_drop || (ls_drn_req && $stable(
      ls_drn_bank
  )));

  // ENTRY ERRORS
  // An entry error is reported once, by the drain that removes the entry.
  a_entry_event_at_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_sb_err_ev |-> stbuf_drained && ls_sb_err_idx == stbuf_head[2:0]);

  a_dropped_entry_logged :
  assert property (@(posedge clk) disable iff (!rst_n) stbuf_drop |-> ls_sb_err_ev && ls_sb_err_ue);

  a_drop_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) stbuf_drop |-> !ls_drn_req);

  // E1 HOLD AND REQUESTS
  // The hold is the registered outcome of the decision made in the cycle before.
  a_hold_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ls_hold_e1 == $past(hold_next));

  a_hold_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) ls_hold_copies == {5{ls_hold_e1}});

  a_no_request_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) next_blocked |-> !ls_core_req_r);

  a_hold_has_access :
  assert property (@(posedge clk) disable iff (!rst_n) ls_hold_e1 |-> ls_v_e1);

  // A read leaves E1 only with the banks it won in the cycle before, whether it
  // came straight from R or was held.
  a_access_leaves_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_v_e1 && ls_read_e1 && !ls_hold_e1 |-> ls_core_req_e1 && dt_core_gnt_e1 && $past(
      ls_core_req_r && dt_core_win_r
  ));

  // A load behind a store to the same word holds until the entry has drained.
  a_read_sees_no_older_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    dt_core_gnt_e1 |-> (ls_overlap_e1 & stbuf_valid) == 8'd0);

  a_store_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ls_v_e1 && ls_alloc_e1 && !ls_hold_e1 |-> !stbuf_full);

  a_bank_set_latched :
  assert property (@(posedge clk) disable iff (!rst_n || cm_squash) ls_hold_e1 |=> $stable(
      ls_core_bank_e1
  ));

endmodule

bind ldsp_lsu ldsp_lsu_sva u_lsu_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cm_squash(cm_squash),
    .ls_hold_e1(ls_hold_e1),
    .ls_hold_copies({
      ls_hold_e1_issue, ls_hold_e1_scalar, ls_hold_e1_vmac, ls_hold_e1_valu, ls_hold_e1_errctl
    }),
    .hold_next(hold_next),
    .next_blocked(next_blocked),
    .ls_core_req_r(ls_core_req_r),
    .dt_core_win_r(dt_core_win_r),
    .ls_v_e1(ls_v_e1),
    .ls_read_e1(ls_read_e1_q),
    .ls_alloc_e1(ls_alloc_e1_q),
    .ls_overlap_e1(ls_overlap_e1),
    .ls_core_req_e1(ls_core_req_e1),
    .ls_core_bank_e1(ls_core_bank_e1),
    .dt_core_gnt_e1(dt_core_gnt_e1),
    .alloc_e1(alloc_e1),
    .ls_st_commit(ls_st_commit),
    .ls_drn_req(ls_drn_req),
    .ls_drn_bank(ls_drn_bank),
    .dt_drn_gnt(dt_drn_gnt),
    .stbuf_full(u_stbuf.full_o),
    .stbuf_drained(u_stbuf.drained),
    .stbuf_head_ready(u_stbuf.head_ready),
    .stbuf_tail(u_stbuf.tail_ptr),
    .stbuf_commit(u_stbuf.commit_ptr),
    .stbuf_head(u_stbuf.head_ptr),
    .stbuf_valid(u_stbuf.valid),
    .stbuf_committed(u_stbuf.committed),
    .stbuf_drop(u_stbuf.drop),
    .ls_sb_err_ev(ls_sb_err_ev),
    .ls_sb_err_ue(ls_sb_err_ue),
    .ls_sb_err_idx(ls_sb_err_idx)
);
