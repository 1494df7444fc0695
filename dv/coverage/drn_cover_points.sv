// cover points of the test plan, bound into the units for coverage builds only

module drn_cover_msg (
    input logic clk,
    input logic rst_n,
    input logic released,
    input logic crc_fail,
    input logic masked,
    input logic sow_range,
    input logic sow_jump,
    input logic stale,
    input logic not_converged,
    input logic week_end,
    input logic start_at_decision,
    input logic entry_waiting
);

  msg_released: cover property (@(posedge clk) disable iff (!rst_n) released);
  msg_crc_fail: cover property (@(posedge clk) disable iff (!rst_n) crc_fail);
  msg_masked_type: cover property (@(posedge clk) disable iff (!rst_n) masked);
  msg_sow_out_of_range: cover property (@(posedge clk) disable iff (!rst_n) sow_range);
  msg_sow_jump: cover property (@(posedge clk) disable iff (!rst_n) sow_jump);
  msg_stale: cover property (@(posedge clk) disable iff (!rst_n) stale);
  msg_not_converged: cover property (@(posedge clk) disable iff (!rst_n) not_converged);
  msg_week_end: cover property (@(posedge clk) disable iff (!rst_n) week_end);
  msg_start_at_decision: cover property (@(posedge clk) disable iff (!rst_n) start_at_decision);
  msg_entry_waiting: cover property (@(posedge clk) disable iff (!rst_n) entry_waiting);

endmodule

module drn_cover_ldpc (
    input logic clk,
    input logic rst_n,
    input logic converged,
    input logic not_converged,
    input logic drop_full,
    input logic stale_at_start,
    input logic stale_at_output,
    input logic drop_invalid,
    input logic flush_busy,
    input logic frame_waiting
);

  ldpc_converged: cover property (@(posedge clk) disable iff (!rst_n) converged);
  ldpc_not_converged: cover property (@(posedge clk) disable iff (!rst_n) not_converged);
  ldpc_queue_full: cover property (@(posedge clk) disable iff (!rst_n) drop_full);
  ldpc_stale_at_start: cover property (@(posedge clk) disable iff (!rst_n) stale_at_start);
  ldpc_stale_at_output: cover property (@(posedge clk) disable iff (!rst_n) stale_at_output);
  ldpc_invalid_codeword: cover property (@(posedge clk) disable iff (!rst_n) drop_invalid);
  ldpc_flush_busy: cover property (@(posedge clk) disable iff (!rst_n) flush_busy);
  ldpc_frame_waiting: cover property (@(posedge clk) disable iff (!rst_n) frame_waiting);

endmodule

module drn_cover_fsync (
    input logic clk,
    input logic rst_n,
    input logic synced,
    input logic slip,
    input logic miss_loss,
    input logic fail_loss,
    input logic invalid_read,
    input logic job_drop,
    input logic stale,
    input logic read
);

  logic read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  fsync_sync: cover property (@(posedge clk) disable iff (!rst_n) synced);
  fsync_slip: cover property (@(posedge clk) disable iff (!rst_n) slip);
  fsync_miss_loss: cover property (@(posedge clk) disable iff (!rst_n) miss_loss);
  fsync_fail_loss: cover property (@(posedge clk) disable iff (!rst_n) fail_loss);
  fsync_invalid_read: cover property (@(posedge clk) disable iff (!rst_n) invalid_read);
  fsync_job_drop: cover property (@(posedge clk) disable iff (!rst_n) job_drop);
  fsync_stale_symbol: cover property (@(posedge clk) disable iff (!rst_n) stale);
  fsync_back_to_back_reads: cover property (@(posedge clk) disable iff (!rst_n) read && read_q);

endmodule

module drn_cover_ring #(
    parameter int unsigned MAX_OUTSTANDING = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       drop_full,
    input logic [2:0] outstanding,
    input logic       fifo_drop,
    input logic       drop_overrun,
    input logic       reset_pending,
    input logic       draining,
    input logic       bus_drop,
    input logic       halted
);

  ring_full_under_traffic: cover property (@(posedge clk) disable iff (!rst_n) drop_full);
  ring_two_outstanding: cover property (@(posedge clk) disable iff (!rst_n) outstanding >= 3'd2);
  ring_all_outstanding: cover property (@(posedge clk) disable iff (!rst_n)
      outstanding == 3'(MAX_OUTSTANDING));
  ring_fifo_full: cover property (@(posedge clk) disable iff (!rst_n) fifo_drop);
  ring_overrun: cover property (@(posedge clk) disable iff (!rst_n) drop_overrun);
  ring_reset_pending: cover property (@(posedge clk) disable iff (!rst_n)
      reset_pending && outstanding != '0);
  ring_disable_pending: cover property (@(posedge clk) disable iff (!rst_n)
      draining && outstanding != '0);
  ring_bus_error: cover property (@(posedge clk) disable iff (!rst_n) bus_drop);
  ring_halted: cover property (@(posedge clk) disable iff (!rst_n) halted);

endmodule

module drn_cover_apb (
    input logic clk,
    input logic rst_n,
    input logic timeout
);

  host_bus_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout);

endmodule

module drn_cover_top (
    input logic clk,
    input logic rst_n,
    input logic handover,
    input logic synced,
    input logic lock_lost,
    input logic saturated_in_lock,
    input logic message_entry,
    input logic pps
);

  top_handover: cover property (@(posedge clk) disable iff (!rst_n) handover);
  top_frame_sync: cover property (@(posedge clk) disable iff (!rst_n) synced);
  top_lock_lost: cover property (@(posedge clk) disable iff (!rst_n) lock_lost);
  top_saturated_in_lock: cover property (@(posedge clk) disable iff (!rst_n) saturated_in_lock);
  top_message_entry: cover property (@(posedge clk) disable iff (!rst_n) message_entry);
  top_pps: cover property (@(posedge clk) disable iff (!rst_n) pps);

endmodule

bind drn_msg drn_cover_msg cover_points (
    .clk              (clk),
    .rst_n            (rst_n),
    .released         (count_event[CNT_RELEASE]),
    .crc_fail         (count_event[CNT_CRC]),
    .masked           (count_event[CNT_MASKED]),
    .sow_range        (count_event[CNT_SOW_RANGE]),
    .sow_jump         (count_event[CNT_SOW_JUMP]),
    .stale            (count_event[CNT_STALE]),
    .not_converged    (count_event[CNT_NO_CONVERGENCE]),
    .week_end         (decide && checked && !jump && sow == '0
        && ref_valid[CHANNEL_INDEX_W'(held.channel)]),
    .start_at_decision(decide && init_valid && init.channel == held.channel),
    .entry_waiting    (entry_valid && !entry_ready)
);

bind drn_ldpc drn_cover_ldpc cover_points (
    .clk            (clk),
    .rst_n          (rst_n),
    .converged      (frame_valid && frame_ready && frame.converged),
    .not_converged  (frame_valid && frame_ready && !frame.converged),
    .drop_full      (drop_full),
    .stale_at_start (state == S_FETCH && queue_pop_valid && fetch_stale && !flush),
    .stale_at_output(output_done && output_stale),
    .drop_invalid   (drop_invalid),
    .flush_busy     (flush && busy && queue_count != '0),
    .frame_waiting  (frame_valid && !frame_ready)
);

bind drn_fsync drn_cover_fsync cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .synced      (count_event[CNT_SYNC]),
    .slip        (count_event[CNT_SLIP]),
    .miss_loss   (count_event[CNT_MISS_LOSS]),
    .fail_loss   (count_event[CNT_FAIL_LOSS]),
    .invalid_read(count_event[CNT_INVALID]),
    .job_drop    (count_event[CNT_JOB_DROP]),
    .stale       (count_event[CNT_STALE]),
    .read        (cw_rd_valid)
);

bind drn_host_ring drn_cover_ring #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) cover_points (
    .clk          (clk),
    .rst_n        (rst_n),
    .drop_full    (drop_full),
    .outstanding  (3'(outstanding)),
    .fifo_drop    (fifo_drop),
    .drop_overrun (drop_overrun),
    .reset_pending(reset_pending),
    .draining     (draining),
    .bus_drop     (bus_drop),
    .halted       (halted)
);

bind drn_host_apb drn_cover_apb cover_points (
    .clk    (clk),
    .rst_n  (rst_n),
    .timeout(timeout_event)
);

bind drn_top drn_cover_top cover_points (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .handover         (evt_acq_handover),
    .synced           (evt_sync),
    .lock_lost        (evt_lock_lost),
    .saturated_in_lock(|fe_evt_sat && |u_trk.phase_lock),
    .message_entry    (u_host.msg_valid && u_host.msg_ready),
    .pps              (evt_pps)
);
