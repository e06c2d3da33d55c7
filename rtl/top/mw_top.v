// Milkweed-DPI top level
//
// Frames from the MAC are parsed, written once into the packet buffer, and
// described by START and END records that flow through one in-order chain of
// units (prs, hcl, flw, tro, anc, ver, rul, vdt). Each unit keeps its slice of
// the flow context in a slot RAM; the full context lives in DRAM behind mw_mem.
module mw_top #(
    parameter integer SLOTS = 8192,
    parameter integer PBF_CELLS = 4096,
    parameter integer HANDLERS = 64,
    parameter integer PARK_ENTRIES = 256,
    parameter integer STASH_ENTRIES = 256,
    parameter integer BLOOM_REPLICAS = 32,
    parameter integer HCL_GROUPS_P = 16
) (
    input wire clk,
    input wire rst_n,

    // MAC side
    input  wire [511:0] s_axis_tdata,
    input  wire [ 63:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire         s_axis_tuser,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,

    // Switch side
    output wire [511:0] m_axis_tdata,
    output wire [ 63:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire         m_axis_tuser,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,

    // DRAM master
    output wire [  7:0] m_axi_dram_awid,
    output wire [ 39:0] m_axi_dram_awaddr,
    output wire [  7:0] m_axi_dram_awlen,
    output wire [  2:0] m_axi_dram_awsize,
    output wire [  1:0] m_axi_dram_awburst,
    output wire         m_axi_dram_awvalid,
    input  wire         m_axi_dram_awready,
    output wire [511:0] m_axi_dram_wdata,
    output wire [ 63:0] m_axi_dram_wstrb,
    output wire         m_axi_dram_wlast,
    output wire         m_axi_dram_wvalid,
    input  wire         m_axi_dram_wready,
    input  wire [  7:0] m_axi_dram_bid,
    input  wire [  1:0] m_axi_dram_bresp,
    input  wire         m_axi_dram_bvalid,
    output wire         m_axi_dram_bready,
    output wire [  7:0] m_axi_dram_arid,
    output wire [ 39:0] m_axi_dram_araddr,
    output wire [  7:0] m_axi_dram_arlen,
    output wire [  2:0] m_axi_dram_arsize,
    output wire [  1:0] m_axi_dram_arburst,
    output wire         m_axi_dram_arvalid,
    input  wire         m_axi_dram_arready,
    input  wire [  7:0] m_axi_dram_rid,
    input  wire [511:0] m_axi_dram_rdata,
    input  wire [  1:0] m_axi_dram_rresp,
    input  wire         m_axi_dram_rlast,
    input  wire         m_axi_dram_rvalid,
    output wire         m_axi_dram_rready,

    // Host master
    output wire [  3:0] m_axi_host_awid,
    output wire [ 63:0] m_axi_host_awaddr,
    output wire [  7:0] m_axi_host_awlen,
    output wire [  2:0] m_axi_host_awsize,
    output wire [  1:0] m_axi_host_awburst,
    output wire         m_axi_host_awvalid,
    input  wire         m_axi_host_awready,
    output wire [255:0] m_axi_host_wdata,
    output wire [ 31:0] m_axi_host_wstrb,
    output wire         m_axi_host_wlast,
    output wire         m_axi_host_wvalid,
    input  wire         m_axi_host_wready,
    input  wire [  3:0] m_axi_host_bid,
    input  wire [  1:0] m_axi_host_bresp,
    input  wire         m_axi_host_bvalid,
    output wire         m_axi_host_bready,
    output wire [  3:0] m_axi_host_arid,
    output wire [ 63:0] m_axi_host_araddr,
    output wire [  7:0] m_axi_host_arlen,
    output wire [  2:0] m_axi_host_arsize,
    output wire [  1:0] m_axi_host_arburst,
    output wire         m_axi_host_arvalid,
    input  wire         m_axi_host_arready,
    input  wire [  3:0] m_axi_host_rid,
    input  wire [255:0] m_axi_host_rdata,
    input  wire [  1:0] m_axi_host_rresp,
    input  wire         m_axi_host_rlast,
    input  wire         m_axi_host_rvalid,
    output wire         m_axi_host_rready,

    // Control
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);

  `include "mw_stream.vh"
  `include "mw_ctx.vh"
  `include "mw_tbl.vh"
  `include "mw_csr_map.vh"
  `include "mw_mem_if.vh"

  // Record links between units
  wire                    prs_dn_valid;
  wire                    hcl_up_ready;
  wire [  REC_TYPE_W-1:0] prs_dn_type;
  wire [  REC_SLOT_W-1:0] prs_dn_slot;
  wire [  REC_FLOW_W-1:0] prs_dn_flow;
  wire [   REC_TAG_W-1:0] prs_dn_tag;
  wire [  REC_DATA_W-1:0] prs_dn_data;

  wire                    hcl_dn_valid;
  wire                    flw_up_ready;
  wire [  REC_TYPE_W-1:0] hcl_dn_type;
  wire [  REC_SLOT_W-1:0] hcl_dn_slot;
  wire [  REC_FLOW_W-1:0] hcl_dn_flow;
  wire [   REC_TAG_W-1:0] hcl_dn_tag;
  wire [  REC_DATA_W-1:0] hcl_dn_data;

  wire                    flw_dn_valid;
  wire                    tro_up_ready;
  wire [  REC_TYPE_W-1:0] flw_dn_type;
  wire [  REC_SLOT_W-1:0] flw_dn_slot;
  wire [  REC_FLOW_W-1:0] flw_dn_flow;
  wire [   REC_TAG_W-1:0] flw_dn_tag;
  wire [  REC_DATA_W-1:0] flw_dn_data;

  wire                    tro_dn_valid;
  wire                    anc_up_ready;
  wire [  REC_TYPE_W-1:0] tro_dn_type;
  wire [  REC_SLOT_W-1:0] tro_dn_slot;
  wire [  REC_FLOW_W-1:0] tro_dn_flow;
  wire [   REC_TAG_W-1:0] tro_dn_tag;
  wire [  REC_DATA_W-1:0] tro_dn_data;

  wire                    anc_dn_valid;
  wire                    ver_up_ready;
  wire                    anc_dn_ctl_valid;
  wire [  REC_TYPE_W-1:0] anc_dn_type;
  wire [  REC_SLOT_W-1:0] anc_dn_slot;
  wire [  REC_FLOW_W-1:0] anc_dn_flow;
  wire [   REC_TAG_W-1:0] anc_dn_tag;
  wire [  REC_DATA_W-1:0] anc_dn_data;
  wire                    anc_dn_lane_valid;
  wire [        PL_W-1:0] anc_dn_lane;

  wire                    ver_dn_valid;
  wire                    rul_up_ready;
  wire                    ver_dn_ctl_valid;
  wire [  REC_TYPE_W-1:0] ver_dn_type;
  wire [  REC_SLOT_W-1:0] ver_dn_slot;
  wire [  REC_FLOW_W-1:0] ver_dn_flow;
  wire [   REC_TAG_W-1:0] ver_dn_tag;
  wire [  REC_DATA_W-1:0] ver_dn_data;
  wire                    ver_dn_lane_valid;
  wire [        MT_W-1:0] ver_dn_lane;

  wire                    rul_dn_valid;
  wire                    vdt_up_ready;
  wire [  REC_TYPE_W-1:0] rul_dn_type;
  wire [  REC_SLOT_W-1:0] rul_dn_slot;
  wire [  REC_FLOW_W-1:0] rul_dn_flow;
  wire [   REC_TAG_W-1:0] rul_dn_tag;
  wire [  REC_DATA_W-1:0] rul_dn_data;

  // Re-injected frames, mw_tro to mw_prs
  wire                    tro_rij_valid;
  wire                    prs_rij_ready;
  wire [           511:0] tro_rij_data;
  wire [            63:0] tro_rij_keep;
  wire                    tro_rij_last;
  wire                    tro_rij_lost;
  wire                    tro_rij_kept;
  wire [     EPOCH_W-1:0] tro_rij_epoch;

  // Packet buffer write side
  wire                    prs_rsv_valid;
  wire                    pbf_rsv_ready;
  wire [     CELLS_W-1:0] prs_rsv_cells;
  wire                    prs_rsv_reinj;
  wire [    HANDLE_W-1:0] pbf_rsv_handle;
  wire                    prs_wr_valid;
  wire                    pbf_wr_ready;
  wire [           511:0] prs_wr_data;
  wire                    prs_wr_last;
  wire [             6:0] prs_wr_bytes;
  wire [    HANDLE_W-1:0] pbf_cur_handle;
  wire [       LEN_W-1:0] pbf_cur_bytes;
  wire                    pbf_cur_active;
  wire                    flw_park_credit;
  wire                    pbf_mac_room;

  // Packet buffer read clients
  wire                    anc_pbf_req_valid;
  wire                    pbf_scan_req_ready;
  wire [    HANDLE_W-1:0] anc_pbf_req_cell;
  wire                    pbf_scan_rsp_valid;
  wire [  PBF_CELL_W-1:0] pbf_scan_rsp_data;
  wire [    HANDLE_W-1:0] pbf_scan_rsp_next;

  wire                    vdt_pbf_req_valid;
  wire                    pbf_egr_req_ready;
  wire [    HANDLE_W-1:0] vdt_pbf_req_cell;
  wire                    pbf_egr_rsp_valid;
  wire [  PBF_CELL_W-1:0] pbf_egr_rsp_data;
  wire [    HANDLE_W-1:0] pbf_egr_rsp_next;

  wire                    tro_pbf_req_valid;
  wire                    pbf_hold_req_ready;
  wire [    HANDLE_W-1:0] tro_pbf_req_cell;
  wire                    pbf_hold_rsp_valid;
  wire [  PBF_CELL_W-1:0] pbf_hold_rsp_data;
  wire [    HANDLE_W-1:0] pbf_hold_rsp_next;

  wire                    hif_pbf_req_valid;
  wire                    pbf_mirr_req_ready;
  wire [    HANDLE_W-1:0] hif_pbf_req_cell;
  wire                    pbf_mirr_rsp_valid;
  wire [  PBF_CELL_W-1:0] pbf_mirr_rsp_data;
  wire [    HANDLE_W-1:0] pbf_mirr_rsp_next;

  // Packet buffer frees
  wire                    vdt_free_valid;
  wire                    pbf_egr_free_ready;
  wire [    HANDLE_W-1:0] vdt_free_head;
  wire [     CELLS_W-1:0] vdt_free_cells;
  wire                    tro_free_valid;
  wire                    pbf_hold_free_ready;
  wire [    HANDLE_W-1:0] tro_free_head;
  wire [     CELLS_W-1:0] tro_free_cells;

  // DRAM clients
  wire                    flw_mem_rd_valid;
  wire                    mem_flw_rd_ready;
  wire [ DRAM_ADDR_W-1:0] flw_mem_rd_addr;
  wire [   MEM_LEN_W-1:0] flw_mem_rd_len;
  wire [   MEM_TAG_W-1:0] flw_mem_rd_tag;
  wire                    mem_flw_rdat_valid;
  wire [ DRAM_DATA_W-1:0] mem_flw_rdat_data;
  wire [   MEM_TAG_W-1:0] mem_flw_rdat_tag;
  wire                    mem_flw_rdat_last;
  wire                    mem_flw_rdat_err;
  wire                    flw_mem_rdat_free;
  wire                    flw_mem_wr_valid;
  wire                    mem_flw_wr_ready;
  wire [ DRAM_ADDR_W-1:0] flw_mem_wr_addr;
  wire [   MEM_LEN_W-1:0] flw_mem_wr_len;
  wire [   MEM_TAG_W-1:0] flw_mem_wr_tag;
  wire                    flw_mem_wdat_valid;
  wire                    mem_flw_wdat_ready;
  wire [ DRAM_DATA_W-1:0] flw_mem_wdat_data;
  wire                    flw_mem_wdat_last;
  wire                    mem_flw_b_valid;
  wire [   MEM_TAG_W-1:0] mem_flw_b_tag;
  wire                    mem_flw_b_err;

  wire                    tro_mem_rd_valid;
  wire                    mem_tro_rd_ready;
  wire [ DRAM_ADDR_W-1:0] tro_mem_rd_addr;
  wire [   MEM_LEN_W-1:0] tro_mem_rd_len;
  wire [   MEM_TAG_W-1:0] tro_mem_rd_tag;
  wire                    mem_tro_rdat_valid;
  wire [ DRAM_DATA_W-1:0] mem_tro_rdat_data;
  wire [   MEM_TAG_W-1:0] mem_tro_rdat_tag;
  wire                    mem_tro_rdat_last;
  wire                    mem_tro_rdat_err;
  wire                    tro_mem_rdat_free;
  wire                    tro_mem_wr_valid;
  wire                    mem_tro_wr_ready;
  wire [ DRAM_ADDR_W-1:0] tro_mem_wr_addr;
  wire [   MEM_LEN_W-1:0] tro_mem_wr_len;
  wire [   MEM_TAG_W-1:0] tro_mem_wr_tag;
  wire                    tro_mem_wdat_valid;
  wire                    mem_tro_wdat_ready;
  wire [ DRAM_DATA_W-1:0] tro_mem_wdat_data;
  wire                    tro_mem_wdat_last;
  wire                    mem_tro_b_valid;
  wire [   MEM_TAG_W-1:0] mem_tro_b_tag;
  wire                    mem_tro_b_err;

  wire                    rul_mem_rd_valid;
  wire                    mem_rul_rd_ready;
  wire [ DRAM_ADDR_W-1:0] rul_mem_rd_addr;
  wire [   MEM_LEN_W-1:0] rul_mem_rd_len;
  wire [   MEM_TAG_W-1:0] rul_mem_rd_tag;
  wire                    mem_rul_rdat_valid;
  wire [ DRAM_DATA_W-1:0] mem_rul_rdat_data;
  wire [   MEM_TAG_W-1:0] mem_rul_rdat_tag;
  wire                    mem_rul_rdat_last;
  wire                    mem_rul_rdat_err;
  wire                    rul_mem_rdat_free;
  wire                    rul_mem_wr_valid;
  wire                    mem_rul_wr_ready;
  wire [ DRAM_ADDR_W-1:0] rul_mem_wr_addr;
  wire [   MEM_LEN_W-1:0] rul_mem_wr_len;
  wire [   MEM_TAG_W-1:0] rul_mem_wr_tag;
  wire                    rul_mem_wdat_valid;
  wire                    mem_rul_wdat_ready;
  wire [ DRAM_DATA_W-1:0] rul_mem_wdat_data;
  wire                    rul_mem_wdat_last;
  wire                    mem_rul_b_valid;
  wire [   MEM_TAG_W-1:0] mem_rul_b_tag;
  wire                    mem_rul_b_err;

  // Side paths between units
  wire                    vdt_ev_valid;
  wire                    flw_ev_ready;
  wire [  REC_SLOT_W-1:0] vdt_ev_slot;
  wire [  REC_FLOW_W-1:0] vdt_ev_flow;
  wire [       CTX_W-1:0] vdt_ev_ctx;
  wire                    vdt_ev_static_dirty;

  wire                    flw_stg_valid;
  wire [             5:0] flw_stg_handler;
  wire [             1:0] flw_stg_line;
  wire [ DRAM_DATA_W-1:0] flw_stg_data;
  wire                    rul_stage_done_valid;
  wire [             5:0] rul_stage_done_handler;

  wire                    tro_drain_valid;
  wire [DRAIN_KIND_W-1:0] tro_drain_kind;
  wire [  REC_SLOT_W-1:0] tro_drain_slot;
  wire [  REC_FLOW_W-1:0] tro_drain_flow;
  wire [             1:0] flw_drain_freed;
  wire                    tro_flush_valid;
  wire                    flw_flush_ready;
  wire [  REC_FLOW_W-1:0] tro_flush_flow;
  wire [   FL_KIND_W-1:0] tro_flush_kind;

  wire                    vdt_al_valid;
  wire                    hif_al_ready;
  wire [           511:0] vdt_al_data;
  wire                    vdt_mir_valid;
  wire                    hif_mir_ready;
  wire [    HANDLE_W-1:0] vdt_mir_handle;
  wire [       LEN_W-1:0] vdt_mir_len;
  wire                    hif_mir_done;
  wire                    prs_stamp;
  wire                    vdt_done_valid;
  wire [     EPOCH_W-1:0] vdt_done_epoch;
  wire                    vdt_held_done_valid;
  wire [     EPOCH_W-1:0] vdt_held_done_epoch;
  wire                    vdt_held_left_valid;
  wire                    tro_held_sent_valid;
  wire [     EPOCH_W-1:0] tro_held_sent_epoch;
  wire                    tro_held_lost_valid;
  wire [     EPOCH_W-1:0] tro_held_lost_epoch;
  wire                    csr_swap_irq_next;
  wire [             1:0] csr_evt;

  // Control and status
  wire                    csr_tbl_valid;
  wire [    TBL_ID_W-1:0] csr_tbl_id;
  wire                    csr_tbl_bank;
  wire [  TBL_ADDR_W-1:0] csr_tbl_addr;
  wire [  TBL_DATA_W-1:0] csr_tbl_data;
  wire [     EPOCH_W-1:0] csr_epoch;
  wire                    csr_parse_action;
  wire [            15:0] csr_fail_mode;
  wire [            15:0] csr_hold_timeout;
  wire [            15:0] csr_idle_timeout;
  wire [            15:0] csr_close_timeout;
  wire [            15:0] csr_aging_rate;
  wire [            15:0] csr_tick;
  wire [            63:0] csr_time;
  wire [ DRAM_ADDR_W-1:0] csr_dir_base;
  wire [ DRAM_ADDR_W-1:0] csr_ctx_base;
  wire [ DRAM_ADDR_W-1:0] csr_set_base;
  wire [ DRAM_ADDR_W-1:0] csr_held_base;
  wire [ DRAM_ADDR_W-1:0] csr_stash_base;
  wire [             4:0] csr_buckets_log2;
  wire                    csr_flow_start;
  wire [            63:0] csr_alert_base;
  wire [             4:0] csr_alert_size_log2;
  wire [            15:0] csr_alert_cons;
  wire [            63:0] csr_mirror_base;
  wire [             4:0] csr_mirror_size_log2;
  wire [            15:0] csr_mirror_post;
  wire [            15:0] csr_irq_count;
  wire [            15:0] csr_irq_timer;
  wire [             1:0] csr_irq_enable_next;
  wire [             1:0] csr_irq_ack;
  wire [            15:0] hif_alert_prod;
  wire [            15:0] hif_mirror_prod;
  wire [             1:0] hif_irq_status;

  // Init sweeps
  wire                    pbf_init_done;
  wire                    flw_init_done;
  wire                    tro_init_done;
  wire                    anc_init_done;
  wire                    ver_init_done;
  wire                    rul_init_done;
  wire                    vdt_init_done;
  wire                    all_init_done;

  // Event pulses
  wire [             7:0] prs_evt;
  wire [             1:0] hcl_evt;
  wire [             7:0] flw_evt;
  wire [             7:0] tro_evt;
  wire [             8:0] tro_hold_evt;
  wire [             1:0] pbf_evt;
  wire [             1:0] anc_evt;
  wire [             6:0] ver_evt;
  wire [             7:0] rul_evt;
  wire [             9:0] vdt_evt;
  wire [             6:0] hif_evt;
  wire [             3:0] mem_evt;
  wire [       EVT_W-1:0] all_evt;

  assign all_init_done = pbf_init_done & flw_init_done & tro_init_done & anc_init_done &
      ver_init_done & rul_init_done & vdt_init_done;

  // Event bits by counter index. Each unit's block of events is shifted to the
  // index of its first event, and unused indices stay zero.
  assign all_evt =
      ({{(EVT_W - 8) {1'b0}}, prs_evt} << EVT_PRS_FRAME) |
      ({{(EVT_W - 2) {1'b0}}, hcl_evt} << EVT_HCL_HDR_OVF) |
      ({{(EVT_W - 8) {1'b0}}, flw_evt} << EVT_FLW_HIT) |
      ({{(EVT_W - 8) {1'b0}}, tro_evt} << EVT_TRO_INORDER) |
      ({{(EVT_W - 9) {1'b0}}, tro_hold_evt} << EVT_TRO_HELD) |
      ({{(EVT_W - 2) {1'b0}}, pbf_evt} << EVT_PBF_RSV_WAIT) |
      ({{(EVT_W - 2) {1'b0}}, anc_evt} << EVT_ANC_CANDIDATE) |
      ({{(EVT_W - 4) {1'b0}}, ver_evt[3:0]} << EVT_VER_MATCH) |
      ({{(EVT_W - 3) {1'b0}}, ver_evt[6:4]} << EVT_VER_CHAIN_SAVE) |
      ({{(EVT_W - 4) {1'b0}}, rul_evt[3:0]} << EVT_RUL_EVENT) |
      ({{(EVT_W - 4) {1'b0}}, rul_evt[7:4]} << EVT_RUL_MOD_CHECK) |
      ({{(EVT_W - 8) {1'b0}}, vdt_evt[7:0]} << EVT_VDT_PASS) |
      ({{(EVT_W - 1) {1'b0}}, vdt_evt[8]} << EVT_VDT_DROP_TCP) |
      ({{(EVT_W - 1) {1'b0}}, vdt_evt[9]} << EVT_VDT_MIRROR_BUSY) |
      ({{(EVT_W - 4) {1'b0}}, hif_evt[3:0]} << EVT_HIF_ALERT) |
      ({{(EVT_W - 3) {1'b0}}, hif_evt[6:4]} << EVT_HIF_MIRROR_DESC_ERR) |
      ({{(EVT_W - 4) {1'b0}}, mem_evt} << EVT_MEM_READ) |
      ({{(EVT_W - 2) {1'b0}}, csr_evt} << EVT_CSR_SWAP);

  // Parser
  mw_prs #(
      .PARK_ENTRIES(PARK_ENTRIES)
  ) u_prs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .rij_valid    (tro_rij_valid),
      .rij_ready    (prs_rij_ready),
      .rij_data     (tro_rij_data),
      .rij_keep     (tro_rij_keep),
      .rij_last     (tro_rij_last),
      .rij_lost     (tro_rij_lost),
      .rij_kept     (tro_rij_kept),
      .rij_epoch    (tro_rij_epoch),
      .rsv_valid    (prs_rsv_valid),
      .rsv_ready    (pbf_rsv_ready),
      .rsv_cells    (prs_rsv_cells),
      .rsv_reinj    (prs_rsv_reinj),
      .rsv_handle   (pbf_rsv_handle),
      .wr_valid     (prs_wr_valid),
      .wr_ready     (pbf_wr_ready),
      .wr_data      (prs_wr_data),
      .wr_last      (prs_wr_last),
      .wr_bytes     (prs_wr_bytes),
      .park_credit  (flw_park_credit),
      .pbf_mac_room (pbf_mac_room),
      .dn_valid     (prs_dn_valid),
      .dn_ready     (hcl_up_ready),
      .dn_type      (prs_dn_type),
      .dn_slot      (prs_dn_slot),
      .dn_flow      (prs_dn_flow),
      .dn_tag       (prs_dn_tag),
      .dn_data      (prs_dn_data),
      .init_done    (all_init_done),
      .epoch        (csr_epoch),
      .stamp        (prs_stamp),
      .evt          (prs_evt)
  );

  // Header classifier
  mw_hcl #(
      .GROUPS(HCL_GROUPS_P)
  ) u_hcl (
      .clk      (clk),
      .rst_n    (rst_n),
      .up_valid (prs_dn_valid),
      .up_ready (hcl_up_ready),
      .up_type  (prs_dn_type),
      .up_slot  (prs_dn_slot),
      .up_flow  (prs_dn_flow),
      .up_tag   (prs_dn_tag),
      .up_data  (prs_dn_data),
      .dn_valid (hcl_dn_valid),
      .dn_ready (flw_up_ready),
      .dn_type  (hcl_dn_type),
      .dn_slot  (hcl_dn_slot),
      .dn_flow  (hcl_dn_flow),
      .dn_tag   (hcl_dn_tag),
      .dn_data  (hcl_dn_data),
      .tbl_valid(csr_tbl_valid),
      .tbl_id   (csr_tbl_id),
      .tbl_bank (csr_tbl_bank),
      .tbl_addr (csr_tbl_addr),
      .tbl_data (csr_tbl_data),
      .evt      (hcl_evt)
  );

  // Flow table and context cache
  // DRAINS and mw_tro's HOLD go together, because mw_tro sends the DRAIN_PASS messages
  mw_flw #(
      .SLOTS        (SLOTS),
      .HANDLERS     (HANDLERS),
      .PARK_ENTRIES (PARK_ENTRIES),
      .STASH_ENTRIES(STASH_ENTRIES),
      .DRAINS       (1)
  ) u_flw (
      .clk               (clk),
      .rst_n             (rst_n),
      .up_valid          (hcl_dn_valid),
      .up_ready          (flw_up_ready),
      .up_type           (hcl_dn_type),
      .up_slot           (hcl_dn_slot),
      .up_flow           (hcl_dn_flow),
      .up_tag            (hcl_dn_tag),
      .up_data           (hcl_dn_data),
      .dn_valid          (flw_dn_valid),
      .dn_ready          (tro_up_ready),
      .dn_type           (flw_dn_type),
      .dn_slot           (flw_dn_slot),
      .dn_flow           (flw_dn_flow),
      .dn_tag            (flw_dn_tag),
      .dn_data           (flw_dn_data),
      .mem_rd_valid      (flw_mem_rd_valid),
      .mem_rd_ready      (mem_flw_rd_ready),
      .mem_rd_addr       (flw_mem_rd_addr),
      .mem_rd_len        (flw_mem_rd_len),
      .mem_rd_tag        (flw_mem_rd_tag),
      .mem_rdat_valid    (mem_flw_rdat_valid),
      .mem_rdat_data     (mem_flw_rdat_data),
      .mem_rdat_tag      (mem_flw_rdat_tag),
      .mem_rdat_last     (mem_flw_rdat_last),
      .mem_rdat_err      (mem_flw_rdat_err),
      .mem_rdat_free     (flw_mem_rdat_free),
      .mem_wr_valid      (flw_mem_wr_valid),
      .mem_wr_ready      (mem_flw_wr_ready),
      .mem_wr_addr       (flw_mem_wr_addr),
      .mem_wr_len        (flw_mem_wr_len),
      .mem_wr_tag        (flw_mem_wr_tag),
      .mem_wdat_valid    (flw_mem_wdat_valid),
      .mem_wdat_ready    (mem_flw_wdat_ready),
      .mem_wdat_data     (flw_mem_wdat_data),
      .mem_wdat_last     (flw_mem_wdat_last),
      .mem_b_valid       (mem_flw_b_valid),
      .mem_b_tag         (mem_flw_b_tag),
      .mem_b_err         (mem_flw_b_err),
      .ev_valid          (vdt_ev_valid),
      .ev_ready          (flw_ev_ready),
      .ev_slot           (vdt_ev_slot),
      .ev_flow           (vdt_ev_flow),
      .ev_ctx            (vdt_ev_ctx),
      .ev_static_dirty   (vdt_ev_static_dirty),
      .stg_valid         (flw_stg_valid),
      .stg_handler       (flw_stg_handler),
      .stg_line          (flw_stg_line),
      .stg_data          (flw_stg_data),
      .stage_done_valid  (rul_stage_done_valid),
      .stage_done_handler(rul_stage_done_handler),
      .drain_valid       (tro_drain_valid),
      .drain_kind        (tro_drain_kind),
      .drain_slot        (tro_drain_slot),
      .drain_flow        (tro_drain_flow),
      .drain_free_count  (flw_drain_freed),
      .flush_valid       (tro_flush_valid),
      .flush_ready       (flw_flush_ready),
      .flush_flow        (tro_flush_flow),
      .flush_kind        (tro_flush_kind),
      .park_credit       (flw_park_credit),
      .dir_base          (csr_dir_base),
      .ctx_base          (csr_ctx_base),
      .set_base          (csr_set_base),
      .stash_base        (csr_stash_base),
      .buckets_log2      (csr_buckets_log2),
      .flow_start        (csr_flow_start),
      .tick              (csr_tick),
      .idle_timeout      (csr_idle_timeout),
      .close_timeout     (csr_close_timeout),
      .aging_rate        (csr_aging_rate),
      .init_done         (flw_init_done),
      .evt               (flw_evt)
  );

  // TCP ordering
  mw_tro #(
      .SLOTS(SLOTS),
      .HOLD (1)
  ) u_tro (
      .clk            (clk),
      .rst_n          (rst_n),
      .up_valid       (flw_dn_valid),
      .up_ready       (tro_up_ready),
      .up_type        (flw_dn_type),
      .up_slot        (flw_dn_slot),
      .up_flow        (flw_dn_flow),
      .up_tag         (flw_dn_tag),
      .up_data        (flw_dn_data),
      .dn_valid       (tro_dn_valid),
      .dn_ready       (anc_up_ready),
      .dn_type        (tro_dn_type),
      .dn_slot        (tro_dn_slot),
      .dn_flow        (tro_dn_flow),
      .dn_tag         (tro_dn_tag),
      .dn_data        (tro_dn_data),
      .mem_rd_valid   (tro_mem_rd_valid),
      .mem_rd_ready   (mem_tro_rd_ready),
      .mem_rd_addr    (tro_mem_rd_addr),
      .mem_rd_len     (tro_mem_rd_len),
      .mem_rd_tag     (tro_mem_rd_tag),
      .mem_rdat_valid (mem_tro_rdat_valid),
      .mem_rdat_data  (mem_tro_rdat_data),
      .mem_rdat_tag   (mem_tro_rdat_tag),
      .mem_rdat_last  (mem_tro_rdat_last),
      .mem_rdat_err   (mem_tro_rdat_err),
      .mem_rdat_free  (tro_mem_rdat_free),
      .mem_wr_valid   (tro_mem_wr_valid),
      .mem_wr_ready   (mem_tro_wr_ready),
      .mem_wr_addr    (tro_mem_wr_addr),
      .mem_wr_len     (tro_mem_wr_len),
      .mem_wr_tag     (tro_mem_wr_tag),
      .mem_wdat_valid (tro_mem_wdat_valid),
      .mem_wdat_ready (mem_tro_wdat_ready),
      .mem_wdat_data  (tro_mem_wdat_data),
      .mem_wdat_last  (tro_mem_wdat_last),
      .mem_b_valid    (mem_tro_b_valid),
      .mem_b_tag      (mem_tro_b_tag),
      .mem_b_err      (mem_tro_b_err),
      .pbf_req_valid  (tro_pbf_req_valid),
      .pbf_req_ready  (pbf_hold_req_ready),
      .pbf_req_cell   (tro_pbf_req_cell),
      .pbf_rsp_valid  (pbf_hold_rsp_valid),
      .pbf_rsp_data   (pbf_hold_rsp_data),
      .pbf_rsp_next   (pbf_hold_rsp_next),
      .free_valid     (tro_free_valid),
      .free_ready     (pbf_hold_free_ready),
      .free_head      (tro_free_head),
      .free_cells     (tro_free_cells),
      .rij_valid      (tro_rij_valid),
      .rij_ready      (prs_rij_ready),
      .rij_data       (tro_rij_data),
      .rij_keep       (tro_rij_keep),
      .rij_last       (tro_rij_last),
      .rij_lost       (tro_rij_lost),
      .rij_kept       (tro_rij_kept),
      .rij_epoch      (tro_rij_epoch),
      .drain_valid    (tro_drain_valid),
      .drain_kind     (tro_drain_kind),
      .drain_slot     (tro_drain_slot),
      .drain_flow     (tro_drain_flow),
      .drain_freed    (flw_drain_freed),
      .flush_valid    (tro_flush_valid),
      .flush_ready    (flw_flush_ready),
      .flush_flow     (tro_flush_flow),
      .flush_kind     (tro_flush_kind),
      .held_base      (csr_held_base),
      .fail_mode      (csr_fail_mode),
      .hold_timeout   (csr_hold_timeout),
      .tick           (csr_tick),
      .held_done      (vdt_held_done_valid),
      .held_lost_valid(tro_held_lost_valid),
      .held_lost_epoch(tro_held_lost_epoch),
      .held_sent_valid(tro_held_sent_valid),
      .held_sent_epoch(tro_held_sent_epoch),
      .init_done      (tro_init_done),
      .evt            (tro_evt),
      .hold_evt       (tro_hold_evt)
  );

  // Packet buffer
  mw_pbf #(
      .CELLS(PBF_CELLS)
  ) u_pbf (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsv_valid      (prs_rsv_valid),
      .rsv_ready      (pbf_rsv_ready),
      .rsv_cells      (prs_rsv_cells),
      .rsv_reinj      (prs_rsv_reinj),
      .rsv_handle     (pbf_rsv_handle),
      .wr_valid       (prs_wr_valid),
      .wr_ready       (pbf_wr_ready),
      .wr_data        (prs_wr_data),
      .wr_last        (prs_wr_last),
      .wr_bytes       (prs_wr_bytes),
      .cur_handle     (pbf_cur_handle),
      .cur_bytes      (pbf_cur_bytes),
      .cur_active     (pbf_cur_active),
      .scan_req_valid (anc_pbf_req_valid),
      .scan_req_ready (pbf_scan_req_ready),
      .scan_req_cell  (anc_pbf_req_cell),
      .scan_rsp_valid (pbf_scan_rsp_valid),
      .scan_rsp_data  (pbf_scan_rsp_data),
      .scan_rsp_next  (pbf_scan_rsp_next),
      .egr_req_valid  (vdt_pbf_req_valid),
      .egr_req_ready  (pbf_egr_req_ready),
      .egr_req_cell   (vdt_pbf_req_cell),
      .egr_rsp_valid  (pbf_egr_rsp_valid),
      .egr_rsp_data   (pbf_egr_rsp_data),
      .egr_rsp_next   (pbf_egr_rsp_next),
      .hold_req_valid (tro_pbf_req_valid),
      .hold_req_ready (pbf_hold_req_ready),
      .hold_req_cell  (tro_pbf_req_cell),
      .hold_rsp_valid (pbf_hold_rsp_valid),
      .hold_rsp_data  (pbf_hold_rsp_data),
      .hold_rsp_next  (pbf_hold_rsp_next),
      .mirr_req_valid (hif_pbf_req_valid),
      .mirr_req_ready (pbf_mirr_req_ready),
      .mirr_req_cell  (hif_pbf_req_cell),
      .mirr_rsp_valid (pbf_mirr_rsp_valid),
      .mirr_rsp_data  (pbf_mirr_rsp_data),
      .mirr_rsp_next  (pbf_mirr_rsp_next),
      .egr_free_valid (vdt_free_valid),
      .egr_free_ready (pbf_egr_free_ready),
      .egr_free_head  (vdt_free_head),
      .egr_free_cells (vdt_free_cells),
      .hold_free_valid(tro_free_valid),
      .hold_free_ready(pbf_hold_free_ready),
      .hold_free_head (tro_free_head),
      .hold_free_cells(tro_free_cells),
      .mac_room       (pbf_mac_room),
      .init_done      (pbf_init_done),
      .evt            (pbf_evt)
  );

  // Anchor scanner
  mw_anc #(
      .SLOTS   (SLOTS),
      .REPLICAS(BLOOM_REPLICAS)
  ) u_anc (
      .clk           (clk),
      .rst_n         (rst_n),
      .up_valid      (tro_dn_valid),
      .up_ready      (anc_up_ready),
      .up_type       (tro_dn_type),
      .up_slot       (tro_dn_slot),
      .up_flow       (tro_dn_flow),
      .up_tag        (tro_dn_tag),
      .up_data       (tro_dn_data),
      .dn_valid      (anc_dn_valid),
      .dn_ready      (ver_up_ready),
      .dn_ctl_valid  (anc_dn_ctl_valid),
      .dn_type       (anc_dn_type),
      .dn_slot       (anc_dn_slot),
      .dn_flow       (anc_dn_flow),
      .dn_tag        (anc_dn_tag),
      .dn_data       (anc_dn_data),
      .dn_lane_valid (anc_dn_lane_valid),
      .dn_lane       (anc_dn_lane),
      .pbf_req_valid (anc_pbf_req_valid),
      .pbf_req_ready (pbf_scan_req_ready),
      .pbf_req_cell  (anc_pbf_req_cell),
      .pbf_rsp_valid (pbf_scan_rsp_valid),
      .pbf_rsp_data  (pbf_scan_rsp_data),
      .pbf_rsp_next  (pbf_scan_rsp_next),
      .pbf_cur_handle(pbf_cur_handle),
      .pbf_cur_bytes (pbf_cur_bytes),
      .pbf_cur_active(pbf_cur_active),
      .tbl_valid     (csr_tbl_valid),
      .tbl_id        (csr_tbl_id),
      .tbl_bank      (csr_tbl_bank),
      .tbl_addr      (csr_tbl_addr),
      .tbl_data      (csr_tbl_data),
      .init_done     (anc_init_done),
      .evt           (anc_evt)
  );

  // Exact verifier
  mw_ver #(
      .SLOTS(SLOTS)
  ) u_ver (
      .clk          (clk),
      .rst_n        (rst_n),
      .up_valid     (anc_dn_valid),
      .up_ready     (ver_up_ready),
      .up_ctl_valid (anc_dn_ctl_valid),
      .up_type      (anc_dn_type),
      .up_slot      (anc_dn_slot),
      .up_flow      (anc_dn_flow),
      .up_tag       (anc_dn_tag),
      .up_data      (anc_dn_data),
      .up_lane_valid(anc_dn_lane_valid),
      .up_lane      (anc_dn_lane),
      .dn_valid     (ver_dn_valid),
      .dn_ready     (rul_up_ready),
      .dn_ctl_valid (ver_dn_ctl_valid),
      .dn_type      (ver_dn_type),
      .dn_slot      (ver_dn_slot),
      .dn_flow      (ver_dn_flow),
      .dn_tag       (ver_dn_tag),
      .dn_data      (ver_dn_data),
      .dn_lane_valid(ver_dn_lane_valid),
      .dn_lane      (ver_dn_lane),
      .tbl_valid    (csr_tbl_valid),
      .tbl_id       (csr_tbl_id),
      .tbl_bank     (csr_tbl_bank),
      .tbl_addr     (csr_tbl_addr),
      .tbl_data     (csr_tbl_data),
      .init_done    (ver_init_done),
      .evt          (ver_evt)
  );

  // Rule processor
  mw_rul #(
      .SLOTS   (SLOTS),
      .HANDLERS(HANDLERS)
  ) u_rul (
      .clk               (clk),
      .rst_n             (rst_n),
      .up_valid          (ver_dn_valid),
      .up_ready          (rul_up_ready),
      .up_ctl_valid      (ver_dn_ctl_valid),
      .up_type           (ver_dn_type),
      .up_slot           (ver_dn_slot),
      .up_flow           (ver_dn_flow),
      .up_tag            (ver_dn_tag),
      .up_data           (ver_dn_data),
      .up_lane_valid     (ver_dn_lane_valid),
      .up_lane           (ver_dn_lane),
      .dn_valid          (rul_dn_valid),
      .dn_ready          (vdt_up_ready),
      .dn_type           (rul_dn_type),
      .dn_slot           (rul_dn_slot),
      .dn_flow           (rul_dn_flow),
      .dn_tag            (rul_dn_tag),
      .dn_data           (rul_dn_data),
      .stg_valid         (flw_stg_valid),
      .stg_handler       (flw_stg_handler),
      .stg_line          (flw_stg_line),
      .stg_data          (flw_stg_data),
      .stage_done_valid  (rul_stage_done_valid),
      .stage_done_handler(rul_stage_done_handler),
      .mem_rd_valid      (rul_mem_rd_valid),
      .mem_rd_ready      (mem_rul_rd_ready),
      .mem_rd_addr       (rul_mem_rd_addr),
      .mem_rd_len        (rul_mem_rd_len),
      .mem_rd_tag        (rul_mem_rd_tag),
      .mem_rdat_valid    (mem_rul_rdat_valid),
      .mem_rdat_data     (mem_rul_rdat_data),
      .mem_rdat_tag      (mem_rul_rdat_tag),
      .mem_rdat_last     (mem_rul_rdat_last),
      .mem_rdat_err      (mem_rul_rdat_err),
      .mem_rdat_free     (rul_mem_rdat_free),
      .mem_wr_valid      (rul_mem_wr_valid),
      .mem_wr_ready      (mem_rul_wr_ready),
      .mem_wr_addr       (rul_mem_wr_addr),
      .mem_wr_len        (rul_mem_wr_len),
      .mem_wr_tag        (rul_mem_wr_tag),
      .mem_wdat_valid    (rul_mem_wdat_valid),
      .mem_wdat_ready    (mem_rul_wdat_ready),
      .mem_wdat_data     (rul_mem_wdat_data),
      .mem_wdat_last     (rul_mem_wdat_last),
      .mem_b_valid       (mem_rul_b_valid),
      .mem_b_tag         (mem_rul_b_tag),
      .mem_b_err         (mem_rul_b_err),
      .set_base          (csr_set_base),
      .tbl_valid         (csr_tbl_valid),
      .tbl_id            (csr_tbl_id),
      .tbl_bank          (csr_tbl_bank),
      .tbl_addr          (csr_tbl_addr),
      .tbl_data          (csr_tbl_data),
      .init_done         (rul_init_done),
      .evt               (rul_evt)
  );

  // Verdict and egress
  mw_vdt #(
      .SLOTS(SLOTS)
  ) u_vdt (
      .clk            (clk),
      .rst_n          (rst_n),
      .up_valid       (rul_dn_valid),
      .up_ready       (vdt_up_ready),
      .up_type        (rul_dn_type),
      .up_slot        (rul_dn_slot),
      .up_flow        (rul_dn_flow),
      .up_tag         (rul_dn_tag),
      .up_data        (rul_dn_data),
      .pbf_req_valid  (vdt_pbf_req_valid),
      .pbf_req_ready  (pbf_egr_req_ready),
      .pbf_req_cell   (vdt_pbf_req_cell),
      .pbf_rsp_valid  (pbf_egr_rsp_valid),
      .pbf_rsp_data   (pbf_egr_rsp_data),
      .pbf_rsp_next   (pbf_egr_rsp_next),
      .free_valid     (vdt_free_valid),
      .free_ready     (pbf_egr_free_ready),
      .free_head      (vdt_free_head),
      .free_cells     (vdt_free_cells),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .ev_valid       (vdt_ev_valid),
      .ev_ready       (flw_ev_ready),
      .ev_slot        (vdt_ev_slot),
      .ev_flow        (vdt_ev_flow),
      .ev_ctx         (vdt_ev_ctx),
      .ev_static_dirty(vdt_ev_static_dirty),
      .al_valid       (vdt_al_valid),
      .al_ready       (hif_al_ready),
      .al_data        (vdt_al_data),
      .mir_valid      (vdt_mir_valid),
      .mir_ready      (hif_mir_ready),
      .mir_handle     (vdt_mir_handle),
      .mir_len        (vdt_mir_len),
      .mir_done       (hif_mir_done),
      .parse_action   (csr_parse_action),
      .fail_mode      (csr_fail_mode),
      .time_now       (csr_time),
      .done_valid     (vdt_done_valid),
      .done_epoch     (vdt_done_epoch),
      .held_done_valid(vdt_held_done_valid),
      .held_done_epoch(vdt_held_done_epoch),
      .held_left_valid(vdt_held_left_valid),
      .init_done      (vdt_init_done),
      .evt            (vdt_evt)
  );

  // Host rings
  mw_hif u_hif (
      .clk             (clk),
      .rst_n           (rst_n),
      .al_valid        (vdt_al_valid),
      .al_ready        (hif_al_ready),
      .al_data         (vdt_al_data),
      .mir_valid       (vdt_mir_valid),
      .mir_ready       (hif_mir_ready),
      .mir_handle      (vdt_mir_handle),
      .mir_len         (vdt_mir_len),
      .mir_done        (hif_mir_done),
      .pbf_req_valid   (hif_pbf_req_valid),
      .pbf_req_ready   (pbf_mirr_req_ready),
      .pbf_req_cell    (hif_pbf_req_cell),
      .pbf_rsp_valid   (pbf_mirr_rsp_valid),
      .pbf_rsp_data    (pbf_mirr_rsp_data),
      .pbf_rsp_next    (pbf_mirr_rsp_next),
      .m_axi_awid      (m_axi_host_awid),
      .m_axi_awaddr    (m_axi_host_awaddr),
      .m_axi_awlen     (m_axi_host_awlen),
      .m_axi_awsize    (m_axi_host_awsize),
      .m_axi_awburst   (m_axi_host_awburst),
      .m_axi_awvalid   (m_axi_host_awvalid),
      .m_axi_awready   (m_axi_host_awready),
      .m_axi_wdata     (m_axi_host_wdata),
      .m_axi_wstrb     (m_axi_host_wstrb),
      .m_axi_wlast     (m_axi_host_wlast),
      .m_axi_wvalid    (m_axi_host_wvalid),
      .m_axi_wready    (m_axi_host_wready),
      .m_axi_bid       (m_axi_host_bid),
      .m_axi_bresp     (m_axi_host_bresp),
      .m_axi_bvalid    (m_axi_host_bvalid),
      .m_axi_bready    (m_axi_host_bready),
      .m_axi_arid      (m_axi_host_arid),
      .m_axi_araddr    (m_axi_host_araddr),
      .m_axi_arlen     (m_axi_host_arlen),
      .m_axi_arsize    (m_axi_host_arsize),
      .m_axi_arburst   (m_axi_host_arburst),
      .m_axi_arvalid   (m_axi_host_arvalid),
      .m_axi_arready   (m_axi_host_arready),
      .m_axi_rid       (m_axi_host_rid),
      .m_axi_rdata     (m_axi_host_rdata),
      .m_axi_rresp     (m_axi_host_rresp),
      .m_axi_rlast     (m_axi_host_rlast),
      .m_axi_rvalid    (m_axi_host_rvalid),
      .m_axi_rready    (m_axi_host_rready),
      .alert_base      (csr_alert_base),
      .alert_size_log2 (csr_alert_size_log2),
      .alert_cons      (csr_alert_cons),
      .mirror_base     (csr_mirror_base),
      .mirror_size_log2(csr_mirror_size_log2),
      .mirror_post     (csr_mirror_post),
      .irq_count       (csr_irq_count),
      .irq_timer       (csr_irq_timer),
      .irq_enable_next (csr_irq_enable_next),
      .swap_irq_next   (csr_swap_irq_next),
      .irq_ack         (csr_irq_ack),
      .alert_prod      (hif_alert_prod),
      .mirror_prod     (hif_mirror_prod),
      .irq_status      (hif_irq_status),
      .irq             (irq),
      .evt             (hif_evt)
  );

  // Control registers
  mw_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .tbl_valid       (csr_tbl_valid),
      .tbl_id          (csr_tbl_id),
      .tbl_bank        (csr_tbl_bank),
      .tbl_addr        (csr_tbl_addr),
      .tbl_data        (csr_tbl_data),
      .epoch           (csr_epoch),
      .stamp           (prs_stamp),
      .done_valid      (vdt_done_valid),
      .done_epoch      (vdt_done_epoch),
      .held_done_valid (vdt_held_left_valid),
      .held_done_epoch (vdt_held_done_epoch),
      .sent_valid      (tro_held_sent_valid),
      .sent_epoch      (tro_held_sent_epoch),
      .lost_valid      (tro_held_lost_valid),
      .lost_epoch      (tro_held_lost_epoch),
      .swap_irq_next   (csr_swap_irq_next),
      .parse_action    (csr_parse_action),
      .fail_mode       (csr_fail_mode),
      .hold_timeout    (csr_hold_timeout),
      .idle_timeout    (csr_idle_timeout),
      .close_timeout   (csr_close_timeout),
      .aging_rate      (csr_aging_rate),
      .tick            (csr_tick),
      .time_now        (csr_time),
      .dir_base        (csr_dir_base),
      .ctx_base        (csr_ctx_base),
      .set_base        (csr_set_base),
      .held_base       (csr_held_base),
      .stash_base      (csr_stash_base),
      .buckets_log2    (csr_buckets_log2),
      .flow_start      (csr_flow_start),
      .alert_base      (csr_alert_base),
      .alert_size_log2 (csr_alert_size_log2),
      .alert_cons      (csr_alert_cons),
      .mirror_base     (csr_mirror_base),
      .mirror_size_log2(csr_mirror_size_log2),
      .mirror_post     (csr_mirror_post),
      .irq_count       (csr_irq_count),
      .irq_timer       (csr_irq_timer),
      .irq_enable_next (csr_irq_enable_next),
      .irq_ack         (csr_irq_ack),
      .alert_prod      (hif_alert_prod),
      .mirror_prod     (hif_mirror_prod),
      .irq_status      (hif_irq_status),
      .init_done       (all_init_done),
      .evt             (all_evt),
      .csr_evt         (csr_evt)
  );

  // DRAM port
  mw_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .flw_rd_valid  (flw_mem_rd_valid),
      .flw_rd_ready  (mem_flw_rd_ready),
      .flw_rd_addr   (flw_mem_rd_addr),
      .flw_rd_len    (flw_mem_rd_len),
      .flw_rd_tag    (flw_mem_rd_tag),
      .flw_rdat_valid(mem_flw_rdat_valid),
      .flw_rdat_data (mem_flw_rdat_data),
      .flw_rdat_tag  (mem_flw_rdat_tag),
      .flw_rdat_last (mem_flw_rdat_last),
      .flw_rdat_err  (mem_flw_rdat_err),
      .flw_rdat_free (flw_mem_rdat_free),
      .flw_wr_valid  (flw_mem_wr_valid),
      .flw_wr_ready  (mem_flw_wr_ready),
      .flw_wr_addr   (flw_mem_wr_addr),
      .flw_wr_len    (flw_mem_wr_len),
      .flw_wr_tag    (flw_mem_wr_tag),
      .flw_wdat_valid(flw_mem_wdat_valid),
      .flw_wdat_ready(mem_flw_wdat_ready),
      .flw_wdat_data (flw_mem_wdat_data),
      .flw_wdat_last (flw_mem_wdat_last),
      .flw_b_valid   (mem_flw_b_valid),
      .flw_b_tag     (mem_flw_b_tag),
      .flw_b_err     (mem_flw_b_err),
      .tro_rd_valid  (tro_mem_rd_valid),
      .tro_rd_ready  (mem_tro_rd_ready),
      .tro_rd_addr   (tro_mem_rd_addr),
      .tro_rd_len    (tro_mem_rd_len),
      .tro_rd_tag    (tro_mem_rd_tag),
      .tro_rdat_valid(mem_tro_rdat_valid),
      .tro_rdat_data (mem_tro_rdat_data),
      .tro_rdat_tag  (mem_tro_rdat_tag),
      .tro_rdat_last (mem_tro_rdat_last),
      .tro_rdat_err  (mem_tro_rdat_err),
      .tro_rdat_free (tro_mem_rdat_free),
      .tro_wr_valid  (tro_mem_wr_valid),
      .tro_wr_ready  (mem_tro_wr_ready),
      .tro_wr_addr   (tro_mem_wr_addr),
      .tro_wr_len    (tro_mem_wr_len),
      .tro_wr_tag    (tro_mem_wr_tag),
      .tro_wdat_valid(tro_mem_wdat_valid),
      .tro_wdat_ready(mem_tro_wdat_ready),
      .tro_wdat_data (tro_mem_wdat_data),
      .tro_wdat_last (tro_mem_wdat_last),
      .tro_b_valid   (mem_tro_b_valid),
      .tro_b_tag     (mem_tro_b_tag),
      .tro_b_err     (mem_tro_b_err),
      .rul_rd_valid  (rul_mem_rd_valid),
      .rul_rd_ready  (mem_rul_rd_ready),
      .rul_rd_addr   (rul_mem_rd_addr),
      .rul_rd_len    (rul_mem_rd_len),
      .rul_rd_tag    (rul_mem_rd_tag),
      .rul_rdat_valid(mem_rul_rdat_valid),
      .rul_rdat_data (mem_rul_rdat_data),
      .rul_rdat_tag  (mem_rul_rdat_tag),
      .rul_rdat_last (mem_rul_rdat_last),
      .rul_rdat_err  (mem_rul_rdat_err),
      .rul_rdat_free (rul_mem_rdat_free),
      .rul_wr_valid  (rul_mem_wr_valid),
      .rul_wr_ready  (mem_rul_wr_ready),
      .rul_wr_addr   (rul_mem_wr_addr),
      .rul_wr_len    (rul_mem_wr_len),
      .rul_wr_tag    (rul_mem_wr_tag),
      .rul_wdat_valid(rul_mem_wdat_valid),
      .rul_wdat_ready(mem_rul_wdat_ready),
      .rul_wdat_data (rul_mem_wdat_data),
      .rul_wdat_last (rul_mem_wdat_last),
      .rul_b_valid   (mem_rul_b_valid),
      .rul_b_tag     (mem_rul_b_tag),
      .rul_b_err     (mem_rul_b_err),
      .m_axi_awid    (m_axi_dram_awid),
      .m_axi_awaddr  (m_axi_dram_awaddr),
      .m_axi_awlen   (m_axi_dram_awlen),
      .m_axi_awsize  (m_axi_dram_awsize),
      .m_axi_awburst (m_axi_dram_awburst),
      .m_axi_awvalid (m_axi_dram_awvalid),
      .m_axi_awready (m_axi_dram_awready),
      .m_axi_wdata   (m_axi_dram_wdata),
      .m_axi_wstrb   (m_axi_dram_wstrb),
      .m_axi_wlast   (m_axi_dram_wlast),
      .m_axi_wvalid  (m_axi_dram_wvalid),
      .m_axi_wready  (m_axi_dram_wready),
      .m_axi_bid     (m_axi_dram_bid),
      .m_axi_bresp   (m_axi_dram_bresp),
      .m_axi_bvalid  (m_axi_dram_bvalid),
      .m_axi_bready  (m_axi_dram_bready),
      .m_axi_arid    (m_axi_dram_arid),
      .m_axi_araddr  (m_axi_dram_araddr),
      .m_axi_arlen   (m_axi_dram_arlen),
      .m_axi_arsize  (m_axi_dram_arsize),
      .m_axi_arburst (m_axi_dram_arburst),
      .m_axi_arvalid (m_axi_dram_arvalid),
      .m_axi_arready (m_axi_dram_arready),
      .m_axi_rid     (m_axi_dram_rid),
      .m_axi_rdata   (m_axi_dram_rdata),
      .m_axi_rresp   (m_axi_dram_rresp),
      .m_axi_rlast   (m_axi_dram_rlast),
      .m_axi_rvalid  (m_axi_dram_rvalid),
      .m_axi_rready  (m_axi_dram_rready),
      .evt           (mem_evt)
  );

endmodule
