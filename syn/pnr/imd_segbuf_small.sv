// Segment buffer at the reduced configuration, for layout.
module imd_segbuf_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         init_done_o,
    output logic         alloc_valid_o,
    output block_t       alloc_block_o,
    input  logic         alloc_take_i,
    input  tenant_t      alloc_tenant_i,
    input  logic         ref_valid_i,
    input  block_t       ref_block_i,
    input  logic [ 1:0]  ref_count_i,
    input  logic         ref_release_i,
    output logic         ref_ready_o,
    output logic         freed_valid_o,
    output tenant_t      freed_tenant_o,
    input  logic         wr_valid_i,
    input  chunk_t       wr_chunk_i,
    input  logic [255:0] wr_data_i,
    output logic         wr_ready_o,
    input  logic         fetch_valid_i     [Cfg.NumLanes],
    input  fetch_req_t   fetch_req_i       [Cfg.NumLanes],
    output logic         fetch_ready_o     [Cfg.NumLanes],
    output logic         fetch_rsp_valid_o [Cfg.NumLanes],
    output fetch_rsp_t   fetch_rsp_o       [Cfg.NumLanes],
    input  logic         rel_valid_i       [Cfg.NumLanes],
    input  block_t       rel_block_i       [Cfg.NumLanes],
    output logic         rel_ready_o       [Cfg.NumLanes]
);

  imd_segbuf #(
      .Cfg(Cfg)
  ) u_segbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_o(init_done_o),
      .alloc_valid_o(alloc_valid_o),
      .alloc_block_o(alloc_block_o),
      .alloc_take_i(alloc_take_i),
      .alloc_tenant_i(alloc_tenant_i),
      .ref_valid_i(ref_valid_i),
      .ref_block_i(ref_block_i),
      .ref_count_i(ref_count_i),
      .ref_release_i(ref_release_i),
      .ref_ready_o(ref_ready_o),
      .freed_valid_o(freed_valid_o),
      .freed_tenant_o(freed_tenant_o),
      .wr_valid_i(wr_valid_i),
      .wr_chunk_i(wr_chunk_i),
      .wr_data_i(wr_data_i),
      .wr_ready_o(wr_ready_o),
      .fetch_valid_i(fetch_valid_i),
      .fetch_req_i(fetch_req_i),
      .fetch_ready_o(fetch_ready_o),
      .fetch_rsp_valid_o(fetch_rsp_valid_o),
      .fetch_rsp_o(fetch_rsp_o),
      .rel_valid_i(rel_valid_i),
      .rel_block_i(rel_block_i),
      .rel_ready_o(rel_ready_o)
  );

endmodule
