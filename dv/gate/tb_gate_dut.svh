`ifdef MSA_TB_COMPANION
msa_companion_top u_dut (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .presetn      (presetn),
    .s_axis_tdata (s_tdata),
    .s_axis_tuser (s_tuser),
    .s_axis_tlast (s_tlast),
    .s_axis_tvalid(s_tvalid),
    .s_axis_tready(s_tready),
    .m_axis_tdata (m_tdata),
    .m_axis_tuser (m_tuser),
    .m_axis_tlast (m_tlast),
    .m_axis_tvalid(m_tvalid),
    .m_axis_tready(m_tready),
    .apb_req_i    (apb_req),
    .apb_rsp_o    (apb_rsp),
    .qreqn        (qreqn),
    .qacceptn     (qacceptn),
    .qdeny        (qdeny),
    .qactive      (qactive),
    .irq          (irq)
);
assign axi_req = '0;
`else
msa_front_top u_dut (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .presetn      (presetn),
    .s_axis_tdata (s_tdata),
    .s_axis_tuser (s_tuser),
    .s_axis_tlast (s_tlast),
    .s_axis_tvalid(s_tvalid),
    .s_axis_tready(s_tready),
    .m_axis_tdata (m_tdata),
    .m_axis_tuser (m_tuser),
    .m_axis_tlast (m_tlast),
    .m_axis_tvalid(m_tvalid),
    .m_axis_tready(m_tready),
    .apb_req_i    (apb_req),
    .apb_rsp_o    (apb_rsp),
    .axi_req_o    (axi_req),
    .axi_rsp_i    (axi_rsp),
    .qreqn        (qreqn),
    .qacceptn     (qacceptn),
    .qdeny        (qdeny),
    .qactive      (qactive),
    .irq          (irq)
);
`endif
