// Imaichi-DPI scan engine, one instance per port pair.
module imd_top
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg       = imd_pkg::ImdCfg,
  parameter type      seg_req_t = imd_pkg::seg_req_t,
  parameter type      seg_rsp_t = imd_pkg::seg_rsp_t,
  parameter type      axi_req_t = imd_pkg::axi_req_t,
  parameter type      axi_rsp_t = imd_pkg::axi_rsp_t,
  parameter type      cpl_req_t = imd_pkg::cpl_req_t,
  parameter type      cpl_rsp_t = imd_pkg::cpl_rsp_t,
  parameter type      apb_req_t = imd_pkg::apb_req_t,
  parameter type      apb_rsp_t = imd_pkg::apb_rsp_t
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  seg_req_t s_seg_req_i,
  output seg_rsp_t s_seg_rsp_o,
  output axi_req_t m_axi_req_o,
  input  axi_rsp_t m_axi_rsp_i,
  output cpl_req_t m_cpl_req_o,
  input  cpl_rsp_t m_cpl_rsp_i,
  input  apb_req_t s_apb_req_i,
  output apb_rsp_t s_apb_rsp_o,
  output logic     irq_o
);

  localparam int unsigned NumLanes   = Cfg.NumLanes;
  localparam int unsigned NumTenants = Cfg.NumTenants;

  // CONFIGURATION AND STATUS
  global_cfg_t            global_cfg;
  tenant_cfg_t            tenant_cfg     [NumTenants];
  logic [NumTenants-1:0]  tenant_stop;
  logic [NumTenants-1:0]  tenant_reset;
  logic [NumTenants-1:0]  tail_write;
  logic                   limits_write;  // a tenant's limits written, for the pools
  tenant_t                limits_tenant;
  rgen_t                  tenant_rgen            [NumTenants];
  logic [NumTenants-1:0]  reset_alias;
  logic [NumTenants-1:0]  tenant_held;
  logic [NumTenants-1:0]  tenant_wait;
  logic [NumTenants-1:0]  tenant_drop;
  logic [NumTenants-1:0]  cur_valid;
  logic [NumTenants-1:0]  cur_slot;
  slot_info_t             slot_info      [NumTenants][2];
  logic [NumTenants-1:0]  ring_err;
  logic [15:0]            ring_head      [NumTenants];
  rptcnt_t                acked          [NumTenants];
  logic [31:0]            bad_tenant_count;
  logic                   init_done;
  logic                   segbuf_init_done;
  logic                   flowctx_init_done;
  logic                   sched_init_done;
  logic                   cpl_init_done;

  // FRONT END
  logic        alloc_valid;
  block_t      alloc_block;
  logic        alloc_take;
  tenant_t     alloc_tenant;
  logic        ref_valid;
  block_t      ref_block;
  logic [1:0]  ref_count;
  logic        ref_release;
  logic        bridge_ask_next;
  logic        bridge_ask;
  tenant_t     bridge_ask_tenant;
  logic        bridge_grant;
  logic        bridge_take;
  logic        bridge_rel_valid;
  bridge_rel_t bridge_rel;
  logic        bridge_rel_ready;
  logic        ref_ready;
  logic        freed_valid;
  tenant_t     freed_tenant;
  logic        buf_wr_valid;
  chunk_t      buf_wr_chunk;
  logic [255:0] buf_wr_data;
  logic        buf_wr_ready;
  logic        hdr_valid;
  seg_hdr_t    hdr;
  logic        hdr_ready;
  logic        piece_valid;
  piece_t      piece;
  logic        piece_ready;
  logic        rec_free_valid;
  rec_t        rec_free_rec;
  tenant_t     rec_free_tenant;
  logic        rec_free_half;
  logic        piece_free_valid;
  tenant_t     piece_free_tenant;
  logic        sp_valid;
  sched_piece_t sp;
  logic        sp_ready;
  logic        sgo_valid;
  state_go_t   sgo;
  logic        sgo_ready;
  logic        rc_valid;
  rec_create_t rc;
  logic        rc_ready;
  logic        sdone_valid;
  rec_t        sdone_rec;
  logic        sdone_ready;
  logic        pin_valid;
  tenant_t     pin_tenant;
  logic        pin_slot;
  logic        pin_inc;

  // LANES
  logic        disp_valid     [NumLanes];
  dispatch_t   disp           [NumLanes];
  logic        disp_stale     [NumLanes];  // admitted before a tenant reset
  logic        disp_ready     [NumLanes];
  logic [CtxW:0] lane_busy    [NumLanes];
  rm_req_t     rm_req         [NumLanes][CandPerLane];
  logic [CandPerLane-1:0] rm_gnt [NumLanes];
  rm_rsp_t     rm_rsp         [NumLanes];
  logic        fetch_valid    [NumLanes];
  fetch_req_t  fetch_req      [NumLanes];
  logic        fetch_ready    [NumLanes];
  logic        fetch_rsp_valid [NumLanes];
  fetch_rsp_t  fetch_rsp      [NumLanes];
  logic        rel_valid      [NumLanes];
  block_t      rel_block      [NumLanes];
  logic        rel_ready      [NumLanes];
  logic        rpt_valid      [NumLanes];
  lane_rpt_t   rpt            [NumLanes];
  logic        rpt_take       [NumLanes];
  logic        rpt_more       [NumLanes];
  logic [NumTenants-1:0] tenant_credit;
  logic        fstate_valid   [NumLanes];
  fstate_t     fstate         [NumLanes];
  logic        fstate_ready   [NumLanes];
  logic        charge_valid   [NumLanes];
  charge_t     charge         [NumLanes];
  logic        charge_ready   [NumLanes];
  logic [NumTenants-1:0] tenant_debt;
  logic        malformed_valid [NumLanes];
  tenant_t     malformed_tenant [NumLanes];

  // BACK END
  logic        rm_wr_valid;
  rm_wr_t      rm_wr;
  logic        rm_wr_ready;
  logic        dma_wr_req_valid;
  dma_wr_req_t dma_wr_req;
  logic        dma_wr_req_ready;
  logic        dma_wr_data_valid;
  logic [127:0] dma_wr_data;
  logic        dma_wr_data_last;
  logic        dma_wr_data_ready;
  logic        dma_wr_done_valid;
  dma_wr_done_t dma_wr_done;
  logic        dma_rd_req_valid;
  dma_rd_req_t dma_rd_req;
  logic        dma_rd_req_ready;
  logic        dma_rd_data_valid;
  dma_rd_data_t dma_rd_data;
  logic        dma_rd_data_ready;
  logic        pend_valid;
  piece_end_t  pend;
  logic        pend_ready;
  logic        rdrop_valid;
  rpt_drop_t   rdrop;
  logic        rdrop_ready;
  logic        rdrop_done_valid;
  rpt_drop_t   rdrop_done;
  logic        seg_pin_valid;
  tenant_t     seg_pin_tenant;
  logic        seg_pin_slot;
  logic        retire_valid;
  tenant_t     retire_tenant;
  logic        retire_slot;
  logic        retire_hold;
  logic [NumTenants-1:0][1:0] slot_retired;
  logic        cmd_valid;
  cmd_t        cmd;
  logic        cmd_ready;
  logic        cmd_done;
  cmd_result_e cmd_result;
  logic        irq_stopped;
  logic        irq_slot_free;

  // COUNTERS
  logic        seg_count_valid;
  tenant_t     seg_count_tenant;
  logic        rpt_count_valid;
  tenant_t     rpt_count_tenant;
  logic        read_count_valid;
  tenant_t     read_count_tenant;
  logic [8:0]  read_count;
  logic        piece_count_valid;
  tenant_t     piece_count_tenant;
  logic        cpl_fire;

  // Pieces are counted as they leave ingress, records as they leave the
  // block, and drops are taken from the records.
  assign piece_count_valid  = piece_valid && piece_ready;
  assign piece_count_tenant = piece.tenant;
  assign cpl_fire           = m_cpl_req_o.tvalid && m_cpl_rsp_i.tready;

  // Ingress opens only when every sweep has ended
  assign init_done = segbuf_init_done && flowctx_init_done && sched_init_done && cpl_init_done;

  // INGRESS AND SEGMENT BUFFER
  imd_ingress #(
    .Cfg       (Cfg),
    .seg_req_t (seg_req_t),
    .seg_rsp_t (seg_rsp_t)
  ) u_ingress (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done),
    .global_cfg_i        (global_cfg),
    .tenant_cfg_i        (tenant_cfg),
    .limits_write_i      (limits_write),
    .limits_tenant_i     (limits_tenant),
    .tenant_stop_i       (tenant_stop),
    .tenant_reset_i      (tenant_reset),
    .tenant_rgen_o       (tenant_rgen),
    .reset_alias_o       (reset_alias),
    .s_seg_req_i         (s_seg_req_i),
    .s_seg_rsp_o         (s_seg_rsp_o),
    .alloc_valid_i       (alloc_valid),
    .alloc_block_i       (alloc_block),
    .alloc_take_o        (alloc_take),
    .alloc_tenant_o      (alloc_tenant),
    .ref_valid_o         (ref_valid),
    .ref_block_o         (ref_block),
    .ref_count_o         (ref_count),
    .ref_release_o       (ref_release),
    .ref_ready_i         (ref_ready),
    .freed_valid_i       (freed_valid),
    .freed_tenant_i      (freed_tenant),
    .wr_valid_o          (buf_wr_valid),
    .wr_chunk_o          (buf_wr_chunk),
    .wr_data_o           (buf_wr_data),
    .wr_ready_i          (buf_wr_ready),
    .hdr_valid_o         (hdr_valid),
    .hdr_o               (hdr),
    .hdr_ready_i         (hdr_ready),
    .piece_valid_o       (piece_valid),
    .piece_o             (piece),
    .piece_ready_i       (piece_ready),
    .rec_free_valid_i    (rec_free_valid),
    .rec_free_rec_i      (rec_free_rec),
    .rec_free_tenant_i   (rec_free_tenant),
    .rec_free_half_i     (rec_free_half),
    .piece_free_valid_i  (piece_free_valid),
    .piece_free_tenant_i (piece_free_tenant),
    .bridge_ask_next_i   (bridge_ask_next),
    .bridge_ask_i        (bridge_ask),
    .bridge_ask_tenant_i (bridge_ask_tenant),
    .bridge_grant_o      (bridge_grant),
    .bridge_take_i       (bridge_take),
    .bridge_rel_valid_i  (bridge_rel_valid),
    .bridge_rel_i        (bridge_rel),
    .bridge_rel_ready_o  (bridge_rel_ready),
    .bad_tenant_count_o  (bad_tenant_count),
    .seg_count_valid_o   (seg_count_valid),
    .seg_count_tenant_o  (seg_count_tenant)
  );

  imd_segbuf #(
    .Cfg (Cfg)
  ) u_segbuf (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_o       (segbuf_init_done),
    .alloc_valid_o     (alloc_valid),
    .alloc_block_o     (alloc_block),
    .alloc_take_i      (alloc_take),
    .alloc_tenant_i    (alloc_tenant),
    .ref_valid_i       (ref_valid),
    .ref_block_i       (ref_block),
    .ref_count_i       (ref_count),
    .ref_release_i     (ref_release),
    .ref_ready_o       (ref_ready),
    .freed_valid_o     (freed_valid),
    .freed_tenant_o    (freed_tenant),
    .wr_valid_i        (buf_wr_valid),
    .wr_chunk_i        (buf_wr_chunk),
    .wr_data_i         (buf_wr_data),
    .wr_ready_o        (buf_wr_ready),
    .fetch_valid_i     (fetch_valid),
    .fetch_req_i       (fetch_req),
    .fetch_ready_o     (fetch_ready),
    .fetch_rsp_valid_o (fetch_rsp_valid),
    .fetch_rsp_o       (fetch_rsp),
    .rel_valid_i       (rel_valid),
    .rel_block_i       (rel_block),
    .rel_ready_o       (rel_ready)
  );

  // FLOW CONTEXT STORE
  imd_flowctx #(
    .Cfg (Cfg)
  ) u_flowctx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_o    (flowctx_init_done),
    .tenant_cfg_i   (tenant_cfg),
    .tenant_stop_i  (tenant_stop),
    .tenant_reset_i (tenant_reset),
    .cur_valid_i    (cur_valid),
    .cur_slot_i     (cur_slot),
    .slot_info_i    (slot_info),
    .slot_retired_i (slot_retired),
    .bridge_ask_next_o (bridge_ask_next),
    .bridge_ask_o   (bridge_ask),
    .bridge_ask_tenant_o (bridge_ask_tenant),
    .bridge_grant_i (bridge_grant),
    .bridge_take_o  (bridge_take),
    .bridge_rel_valid_o (bridge_rel_valid),
    .bridge_rel_o   (bridge_rel),
    .bridge_rel_ready_i (bridge_rel_ready),
    .hdr_valid_i    (hdr_valid),
    .hdr_i          (hdr),
    .hdr_ready_o    (hdr_ready),
    .piece_valid_i  (piece_valid),
    .piece_i        (piece),
    .piece_ready_o  (piece_ready),
    .sp_valid_o     (sp_valid),
    .sp_o           (sp),
    .sp_ready_i     (sp_ready),
    .sgo_valid_o    (sgo_valid),
    .sgo_o          (sgo),
    .sgo_ready_i    (sgo_ready),
    .rc_valid_o     (rc_valid),
    .rc_o           (rc),
    .rc_ready_i     (rc_ready),
    .sdone_valid_o  (sdone_valid),
    .sdone_rec_o    (sdone_rec),
    .sdone_ready_i  (sdone_ready),
    .fstate_valid_i (fstate_valid),
    .fstate_i       (fstate),
    .fstate_ready_o (fstate_ready),
    .pin_valid_o    (pin_valid),
    .pin_tenant_o   (pin_tenant),
    .pin_slot_o     (pin_slot),
    .pin_inc_o      (pin_inc),
    .seg_cnt_valid_o (seg_pin_valid),
    .seg_cnt_tenant_o(seg_pin_tenant),
    .seg_cnt_slot_o  (seg_pin_slot)
  );

  // TENANT SCHEDULER
  imd_sched #(
    .Cfg (Cfg)
  ) u_sched (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_o         (sched_init_done),
    .tenant_cfg_i        (tenant_cfg),
    .tenant_stop_i       (tenant_stop),
    .tenant_reset_i      (tenant_reset),
    .tenant_rgen_i       (tenant_rgen),
    .slot_info_i         (slot_info),
    .sp_valid_i          (sp_valid),
    .sp_i                (sp),
    .sp_ready_o          (sp_ready),
    .sgo_valid_i         (sgo_valid),
    .sgo_i               (sgo),
    .sgo_ready_o         (sgo_ready),
    .disp_valid_o        (disp_valid),
    .disp_o              (disp),
    .disp_stale_o        (disp_stale),
    .disp_ready_i        (disp_ready),
    .lane_busy_i         (lane_busy),
    .charge_valid_i      (charge_valid),
    .charge_i            (charge),
    .charge_ready_o      (charge_ready),
    .tenant_debt_o       (tenant_debt),
    .piece_free_valid_o  (piece_free_valid),
    .piece_free_tenant_o (piece_free_tenant),
    .read_count_valid_o  (read_count_valid),
    .read_count_tenant_o (read_count_tenant),
    .read_count_o        (read_count)
  );

  // MATCHER LANES
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    imd_lane #(
      .Cfg     (Cfg),
      .LaneIdx (lane)
    ) u_lane (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tenant_held_i      (tenant_held),
      .tenant_wait_i      (tenant_wait),
      .tenant_drop_i      (tenant_drop),
      .tenant_stop_i      (tenant_stop),
      .tenant_reset_i     (tenant_reset),
      .tenant_credit_i    (tenant_credit),
      .tenant_debt_i      (tenant_debt),
      .disp_valid_i       (disp_valid[lane]),
      .disp_i             (disp[lane]),
      .disp_stale_i       (disp_stale[lane]),
      .disp_ready_o       (disp_ready[lane]),
      .busy_o             (lane_busy[lane]),
      .rm_req_o           (rm_req[lane]),
      .rm_gnt_i           (rm_gnt[lane]),
      .rm_rsp_i           (rm_rsp[lane]),
      .fetch_valid_o      (fetch_valid[lane]),
      .fetch_req_o        (fetch_req[lane]),
      .fetch_ready_i      (fetch_ready[lane]),
      .fetch_rsp_valid_i  (fetch_rsp_valid[lane]),
      .fetch_rsp_i        (fetch_rsp[lane]),
      .rel_valid_o        (rel_valid[lane]),
      .rel_block_o        (rel_block[lane]),
      .rel_ready_i        (rel_ready[lane]),
      .rpt_valid_o        (rpt_valid[lane]),
      .rpt_o              (rpt[lane]),
      .rpt_more_o         (rpt_more[lane]),
      .rpt_take_i         (rpt_take[lane]),
      .fstate_valid_o     (fstate_valid[lane]),
      .fstate_o           (fstate[lane]),
      .fstate_ready_i     (fstate_ready[lane]),
      .charge_valid_o     (charge_valid[lane]),
      .charge_o           (charge[lane]),
      .charge_ready_i     (charge_ready[lane]),
      .malformed_valid_o  (malformed_valid[lane]),
      .malformed_tenant_o (malformed_tenant[lane])
    );
  end

  // RULE MEMORY
  imd_rulemem #(
    .Cfg (Cfg)
  ) u_rulemem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rm_req),
    .gnt_o      (rm_gnt),
    .rsp_o      (rm_rsp),
    .wr_valid_i (rm_wr_valid),
    .wr_i       (rm_wr),
    .wr_ready_o (rm_wr_ready)
  );

  // REPORT PATH
  imd_report #(
    .Cfg (Cfg)
  ) u_report (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tenant_cfg_i       (tenant_cfg),
    .tenant_reset_i     (tenant_reset),
    .tail_write_i       (tail_write),
    .tenant_held_o      (tenant_held),
    .tenant_wait_o      (tenant_wait),
    .tenant_drop_o      (tenant_drop),
    .rpt_valid_i        (rpt_valid),
    .rpt_i              (rpt),
    .rpt_more_i         (rpt_more),
    .rpt_take_o         (rpt_take),
    .tenant_credit_o    (tenant_credit),
    .wr_req_valid_o     (dma_wr_req_valid),
    .wr_req_o           (dma_wr_req),
    .wr_req_ready_i     (dma_wr_req_ready),
    .wr_data_valid_o    (dma_wr_data_valid),
    .wr_data_o          (dma_wr_data),
    .wr_data_last_o     (dma_wr_data_last),
    .wr_data_ready_i    (dma_wr_data_ready),
    .wr_done_valid_i    (dma_wr_done_valid),
    .wr_done_i          (dma_wr_done),
    .pend_valid_o       (pend_valid),
    .pend_o             (pend),
    .pend_ready_i       (pend_ready),
    .drop_valid_o       (rdrop_valid),
    .drop_o             (rdrop),
    .drop_ready_i       (rdrop_ready),
    .drop_done_valid_i  (rdrop_done_valid),
    .drop_done_i        (rdrop_done),
    .acked_o            (acked),
    .ring_err_o         (ring_err),
    .ring_head_o        (ring_head),
    .rpt_count_valid_o  (rpt_count_valid),
    .rpt_count_tenant_o (rpt_count_tenant)
  );

  // DMA
  imd_dma #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_dma (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wr_req_valid_i  (dma_wr_req_valid),
    .wr_req_i        (dma_wr_req),
    .wr_req_ready_o  (dma_wr_req_ready),
    .wr_data_valid_i (dma_wr_data_valid),
    .wr_data_i       (dma_wr_data),
    .wr_data_last_i  (dma_wr_data_last),
    .wr_data_ready_o (dma_wr_data_ready),
    .wr_done_valid_o (dma_wr_done_valid),
    .wr_done_o       (dma_wr_done),
    .rd_req_valid_i  (dma_rd_req_valid),
    .rd_req_i        (dma_rd_req),
    .rd_req_ready_o  (dma_rd_req_ready),
    .rd_data_valid_o (dma_rd_data_valid),
    .rd_data_o       (dma_rd_data),
    .rd_data_ready_i (dma_rd_data_ready),
    .m_axi_req_o     (m_axi_req_o),
    .m_axi_rsp_i     (m_axi_rsp_i)
  );

  // IMAGE UPDATE
  imd_image #(
    .Cfg (Cfg)
  ) u_image (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cmd_valid_i        (cmd_valid),
    .cmd_i              (cmd),
    .cmd_ready_o        (cmd_ready),
    .cmd_done_o         (cmd_done),
    .cmd_result_o       (cmd_result),
    .slot_info_o        (slot_info),
    .slot_retired_o     (slot_retired),
    .cur_valid_o        (cur_valid),
    .cur_slot_o         (cur_slot),
    .tenant_stop_o      (tenant_stop),
    .tenant_reset_o     (tenant_reset),
    .reset_alias_i      (reset_alias),
    .rd_req_valid_o     (dma_rd_req_valid),
    .rd_req_o           (dma_rd_req),
    .rd_req_ready_i     (dma_rd_req_ready),
    .rd_data_valid_i    (dma_rd_data_valid),
    .rd_data_i          (dma_rd_data),
    .rd_data_ready_o    (dma_rd_data_ready),
    .wr_valid_o         (rm_wr_valid),
    .wr_o               (rm_wr),
    .wr_ready_i         (rm_wr_ready),
    .malformed_valid_i  (malformed_valid),
    .malformed_tenant_i (malformed_tenant),
    .pin_valid_i        (pin_valid),
    .pin_tenant_i       (pin_tenant),
    .pin_slot_i         (pin_slot),
    .pin_inc_i          (pin_inc),
    .seg_pin_valid_i    (seg_pin_valid),
    .seg_pin_tenant_i   (seg_pin_tenant),
    .seg_pin_slot_i     (seg_pin_slot),
    .retire_valid_i     (retire_valid),
    .retire_tenant_i    (retire_tenant),
    .retire_slot_i      (retire_slot),
    .retire_hold_i      (retire_hold),
    .irq_stopped_o      (irq_stopped),
    .irq_slot_free_o    (irq_slot_free)
  );

  // COMPLETION AND ERROR UNIT
  imd_cpl #(
    .Cfg       (Cfg),
    .cpl_req_t (cpl_req_t),
    .cpl_rsp_t (cpl_rsp_t)
  ) u_cpl (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_o         (cpl_init_done),
    .rc_valid_i          (rc_valid),
    .rc_i                (rc),
    .rc_ready_o          (rc_ready),
    .sdone_valid_i       (sdone_valid),
    .sdone_rec_i         (sdone_rec),
    .sdone_ready_o       (sdone_ready),
    .pend_valid_i        (pend_valid),
    .pend_i              (pend),
    .pend_ready_o        (pend_ready),
    .drop_valid_i        (rdrop_valid),
    .drop_i              (rdrop),
    .drop_ready_o        (rdrop_ready),
    .drop_done_valid_o   (rdrop_done_valid),
    .drop_done_o         (rdrop_done),
    .acked_i             (acked),
    .ring_err_i          (ring_err),
    .tenant_rgen_i       (tenant_rgen),
    .m_cpl_req_o         (m_cpl_req_o),
    .m_cpl_rsp_i         (m_cpl_rsp_i),
    .rec_free_valid_o    (rec_free_valid),
    .rec_free_rec_o      (rec_free_rec),
    .rec_free_tenant_o   (rec_free_tenant),
    .rec_free_half_o     (rec_free_half),
    .retire_valid_o      (retire_valid),
    .retire_tenant_o     (retire_tenant),
    .retire_slot_o       (retire_slot),
    .retire_hold_o       (retire_hold)
  );

  // REGISTER BLOCK
  imd_regs #(
    .Cfg       (Cfg),
    .apb_req_t (apb_req_t),
    .apb_rsp_t (apb_rsp_t)
  ) u_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .s_apb_req_i         (s_apb_req_i),
    .s_apb_rsp_o         (s_apb_rsp_o),
    .irq_o               (irq_o),
    .global_cfg_o        (global_cfg),
    .tenant_cfg_o        (tenant_cfg),
    .tail_write_o        (tail_write),
    .limits_write_o      (limits_write),
    .limits_tenant_o     (limits_tenant),
    .cmd_valid_o         (cmd_valid),
    .cmd_o               (cmd),
    .cmd_ready_i         (cmd_ready),
    .cmd_done_i          (cmd_done),
    .cmd_result_i        (cmd_result),
    .init_done_i         (init_done),
    .slot_info_i         (slot_info),
    .cur_valid_i         (cur_valid),
    .cur_slot_i          (cur_slot),
    .tenant_stop_i       (tenant_stop),
    .ring_err_i          (ring_err),
    .ring_head_i         (ring_head),
    .bad_tenant_count_i  (bad_tenant_count),
    .irq_stopped_i       (irq_stopped),
    .irq_slot_free_i     (irq_slot_free),
    .seg_count_valid_i    (seg_count_valid),
    .seg_count_tenant_i   (seg_count_tenant),
    .piece_count_valid_i  (piece_count_valid),
    .piece_count_tenant_i (piece_count_tenant),
    .read_count_valid_i   (read_count_valid),
    .read_count_tenant_i  (read_count_tenant),
    .read_count_i         (read_count),
    .rpt_count_valid_i    (rpt_count_valid),
    .rpt_count_tenant_i   (rpt_count_tenant),
    .cpl_fire_i           (cpl_fire),
    .cpl_data_i           (m_cpl_req_o.tdata),
    .cpl_last_i           (m_cpl_req_o.tlast)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  no_seg_ready_before_init: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done |-> !s_seg_rsp_o.tready);
  no_cpl_valid_before_init: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done |-> !m_cpl_req_o.tvalid);
`endif

endmodule
