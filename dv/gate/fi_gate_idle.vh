`ifndef FI_GATE_IDLE_VH
`define FI_GATE_IDLE_VH

// The macros assign to the regs of the including testbench by name.

// work items and page reads
`define FI_GATE_PAGE_READER_IDLE \
  begin \
    wi_valid = 1'b0; \
    wi = 'bx; \
    rd_ready = 1'b1; \
    rd_rvalid = 1'b0; \
    rd_rdata = 'bx; \
    page_hdr = 'bx; \
  end

// channel reads from fi_tinterp
`define FI_GATE_TINTERP_READER_IDLE \
  begin \
    ti_set_ready = 1'b1; \
    ti_rd_ready = 1'b1; \
    ti_rsp_valid = 1'b0; \
    ti_rsp_h = 'bx; \
    ti_rsp_exp = 'bx; \
    ti_rsp_cov = 'bx; \
    ti_rsp_bstart = 1'bx; \
  end

// interpolation coefficients
`define FI_GATE_COEF_IDLE \
  begin \
    coef_valid = 1'b0; \
    coef_addr = 'bx; \
    coef_data = 'bx; \
  end

// sample vectors from fi_ingress
`define FI_GATE_SV_IDLE \
  begin \
    sv_valid = 1'b0; \
    sv_data = 'bx; \
    sv_index = 'bx; \
  end

// timeline events from fi_loops
`define FI_GATE_TL_IDLE \
  begin \
    tl_valid = 1'b0; \
    tl_event = 'bx; \
  end

// CP estimates from fi_cpml
`define FI_GATE_EST_IDLE \
  begin \
    est_valid = 1'b0; \
    est = 'bx; \
  end

// pilot estimates from fi_ls
`define FI_GATE_PILOT_EST_IDLE \
  begin \
    pil_cfo_valid = 1'b0; \
    pil_cfo = 'bx; \
    fpt_valid = 1'b0; \
    fpt_timing = 'bx; \
    pil_epoch = 'bx; \
  end

// numerology at its reset values
`define FI_GATE_NUMEROLOGY_RESET \
  begin \
    cfg_scs = 1'b1; \
    cfg_fft_log2 = 4'd12; \
  end

// both sides of a FIFO part of fi_eq
`define FI_GATE_FIFO_IDLE \
  begin \
    s_valid = 1'b0; \
    s_data = 'bx; \
    m_ready = 1'b1; \
  end

`endif
