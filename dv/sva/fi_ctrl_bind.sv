bind fi_ctrl fi_ctrl_sva u_fi_ctrl_sva (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_meas_tvalid (m_meas_tvalid),
    .m_meas_tready (m_meas_tready),
    .m_meas_tdata  (m_meas_tdata),
    .m_meas_tlast  (m_meas_tlast),
    .flush         (flush),
    .ssb_idle      (ssb_idle),
    .eq_idle       (eq_idle),
    .ls_wi_valid   (ls_wi_valid),
    .ls_wi_ready   (ls_wi_ready),
    .eq_wi_valid   (eq_wi_valid),
    .eq_wi_ready   (eq_wi_ready),
    .ssb_wi_valid  (ssb_wi_valid),
    .ssb_wi_ready  (ssb_wi_ready)
);

bind fi_ctrl_pages fi_ctrl_pages_sva u_fi_ctrl_pages_sva (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .flush          (flush),
    .start_valid    (start_valid),
    .start_page     (start_page),
    .start_valid_reg(start_valid_reg),
    .start_page_reg (start_page_reg),
    .start_amount   (start_amount),
    .commit_amount  (commit_amount),
    .decrement_reg  (decrement_reg),
    .free_reg       (free_reg),
    .busy_reg       (busy_reg),
    .page_count     (page_count)
);

bind fi_ctrl_jobs fi_ctrl_jobs_sva u_fi_ctrl_jobs_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .accept       (accept),
    .new_tag      (new_tag),
    .valid_reg    (valid_reg),
    .ending_reg   (ending_reg),
    .rec_take     (rec_take),
    .rec_tag      (rec_tag),
    .eq_done_valid(eq_done_valid),
    .eq_done_tag  (eq_done_tag),
    .eq_done_take (eq_done_take),
    .head_done_tag(head_done_tag),
    .commit_done  (commit_done),
    .commit_error (commit_error)
);

bind fi_ctrl_dispatch fi_ctrl_dispatch_sva u_fi_ctrl_dispatch_sva (
    .aclk              (aclk),
    .aresetn           (aresetn),
    .flush             (flush),
    .inflight_count_reg(inflight_count_reg),
    .grant             (grant),
    .head_found        (head_found),
    .head_valid_reg    (head_valid_reg),
    .head_tag_reg      (head_tag_reg),
    .waiting           (waiting),
    .eq_pick_found     (eq_pick_found),
    .eq_req_valid_reg  (eq_req_valid_reg),
    .eq_cool_reg       (eq_cool_reg),
    .ls_pick_found     (ls_pick_found),
    .ls_req_valid_reg  (ls_req_valid_reg),
    .ssb_pick_found    (ssb_pick_found),
    .ssb_req_valid_reg (ssb_req_valid_reg),
    .entries_free      (entries_free),
    .head_rs_count     (job_rs_count[head_tag_reg])
);

bind fi_ctrl_meas fi_ctrl_meas_sva u_fi_ctrl_meas_sva (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .push          (push),
    .fifo_s_ready  (fifo_s_ready),
    .dropped       (dropped),
    .take          (take),
    .out_valid_reg (out_valid_reg),
    .out_last_reg  (out_last_reg),
    .m_meas_tready (m_meas_tready),
    .word_index_reg(word_index_reg)
);
