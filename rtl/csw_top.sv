// =============================================================================
// csw_top.sv : Clarkia-PSW five-port switch core
// =============================================================================

module csw_top
  import csw_pkg::*;
#(
  parameter bit HOTPLUG_EN = 1'b1,
  parameter bit INTX_EN    = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Port 0 (upstream)
  input  logic               i_p0_rx_valid,
  output logic               o_p0_rx_ready,
  input  logic [UP_BITS-1:0] i_p0_rx_data,
  input  logic [  UP_DW-1:0] i_p0_rx_dwen,
  input  logic               i_p0_rx_sop,
  input  logic               i_p0_rx_eop,
  output logic               o_p0_tx_valid,
  input  logic               i_p0_tx_ready,
  output logic [UP_BITS-1:0] o_p0_tx_data,
  output logic [  UP_DW-1:0] o_p0_tx_dwen,
  output logic               o_p0_tx_sop,
  output logic               o_p0_tx_eop,
  output logic [HCRED_W-1:0] o_p0_cl_ph,
  output logic [DCRED_W-1:0] o_p0_cl_pd,
  output logic [HCRED_W-1:0] o_p0_cl_nph,
  output logic [DCRED_W-1:0] o_p0_cl_npd,
  output logic [HCRED_W-1:0] o_p0_cl_cplh,
  output logic [DCRED_W-1:0] o_p0_cl_cpld,
  output logic [        2:0] o_p0_updfc_req,
  input  logic [        2:0] i_p0_updfc_ack,
  input  logic               i_p0_pfc_valid,
  input  logic               i_p0_pfc_init,
  input  logic [        1:0] i_p0_pfc_cls,
  input  logic [HCRED_W-1:0] i_p0_pfc_hdr,
  input  logic [DCRED_W-1:0] i_p0_pfc_data,
  input  logic               i_p0_link_up,
  output logic               o_p0_link_enable,

  // Port 1
  input  logic               i_p1_rx_valid,
  output logic               o_p1_rx_ready,
  input  logic [DN_BITS-1:0] i_p1_rx_data,
  input  logic [  DN_DW-1:0] i_p1_rx_dwen,
  input  logic               i_p1_rx_sop,
  input  logic               i_p1_rx_eop,
  output logic               o_p1_tx_valid,
  input  logic               i_p1_tx_ready,
  output logic [DN_BITS-1:0] o_p1_tx_data,
  output logic [  DN_DW-1:0] o_p1_tx_dwen,
  output logic               o_p1_tx_sop,
  output logic               o_p1_tx_eop,
  output logic [HCRED_W-1:0] o_p1_cl_ph,
  output logic [DCRED_W-1:0] o_p1_cl_pd,
  output logic [HCRED_W-1:0] o_p1_cl_nph,
  output logic [DCRED_W-1:0] o_p1_cl_npd,
  output logic [HCRED_W-1:0] o_p1_cl_cplh,
  output logic [DCRED_W-1:0] o_p1_cl_cpld,
  output logic [        2:0] o_p1_updfc_req,
  input  logic [        2:0] i_p1_updfc_ack,
  input  logic               i_p1_pfc_valid,
  input  logic               i_p1_pfc_init,
  input  logic [        1:0] i_p1_pfc_cls,
  input  logic [HCRED_W-1:0] i_p1_pfc_hdr,
  input  logic [DCRED_W-1:0] i_p1_pfc_data,
  input  logic               i_p1_link_up,
  output logic               o_p1_link_enable,
  output logic               o_p1_hot_reset,
  input  logic               i_p1_attn_button,
  input  logic               i_p1_presence,
  input  logic               i_p1_mrl_open,
  input  logic               i_p1_power_fault,
  output logic               o_p1_power_on,
  output logic [        1:0] o_p1_attn_ind,
  output logic [        1:0] o_p1_power_ind,

  // Port 2
  input  logic               i_p2_rx_valid,
  output logic               o_p2_rx_ready,
  input  logic [DN_BITS-1:0] i_p2_rx_data,
  input  logic [  DN_DW-1:0] i_p2_rx_dwen,
  input  logic               i_p2_rx_sop,
  input  logic               i_p2_rx_eop,
  output logic               o_p2_tx_valid,
  input  logic               i_p2_tx_ready,
  output logic [DN_BITS-1:0] o_p2_tx_data,
  output logic [  DN_DW-1:0] o_p2_tx_dwen,
  output logic               o_p2_tx_sop,
  output logic               o_p2_tx_eop,
  output logic [HCRED_W-1:0] o_p2_cl_ph,
  output logic [DCRED_W-1:0] o_p2_cl_pd,
  output logic [HCRED_W-1:0] o_p2_cl_nph,
  output logic [DCRED_W-1:0] o_p2_cl_npd,
  output logic [HCRED_W-1:0] o_p2_cl_cplh,
  output logic [DCRED_W-1:0] o_p2_cl_cpld,
  output logic [        2:0] o_p2_updfc_req,
  input  logic [        2:0] i_p2_updfc_ack,
  input  logic               i_p2_pfc_valid,
  input  logic               i_p2_pfc_init,
  input  logic [        1:0] i_p2_pfc_cls,
  input  logic [HCRED_W-1:0] i_p2_pfc_hdr,
  input  logic [DCRED_W-1:0] i_p2_pfc_data,
  input  logic               i_p2_link_up,
  output logic               o_p2_link_enable,
  output logic               o_p2_hot_reset,
  input  logic               i_p2_attn_button,
  input  logic               i_p2_presence,
  input  logic               i_p2_mrl_open,
  input  logic               i_p2_power_fault,
  output logic               o_p2_power_on,
  output logic [        1:0] o_p2_attn_ind,
  output logic [        1:0] o_p2_power_ind,

  // Port 3
  input  logic               i_p3_rx_valid,
  output logic               o_p3_rx_ready,
  input  logic [DN_BITS-1:0] i_p3_rx_data,
  input  logic [  DN_DW-1:0] i_p3_rx_dwen,
  input  logic               i_p3_rx_sop,
  input  logic               i_p3_rx_eop,
  output logic               o_p3_tx_valid,
  input  logic               i_p3_tx_ready,
  output logic [DN_BITS-1:0] o_p3_tx_data,
  output logic [  DN_DW-1:0] o_p3_tx_dwen,
  output logic               o_p3_tx_sop,
  output logic               o_p3_tx_eop,
  output logic [HCRED_W-1:0] o_p3_cl_ph,
  output logic [DCRED_W-1:0] o_p3_cl_pd,
  output logic [HCRED_W-1:0] o_p3_cl_nph,
  output logic [DCRED_W-1:0] o_p3_cl_npd,
  output logic [HCRED_W-1:0] o_p3_cl_cplh,
  output logic [DCRED_W-1:0] o_p3_cl_cpld,
  output logic [        2:0] o_p3_updfc_req,
  input  logic [        2:0] i_p3_updfc_ack,
  input  logic               i_p3_pfc_valid,
  input  logic               i_p3_pfc_init,
  input  logic [        1:0] i_p3_pfc_cls,
  input  logic [HCRED_W-1:0] i_p3_pfc_hdr,
  input  logic [DCRED_W-1:0] i_p3_pfc_data,
  input  logic               i_p3_link_up,
  output logic               o_p3_link_enable,
  output logic               o_p3_hot_reset,
  input  logic               i_p3_attn_button,
  input  logic               i_p3_presence,
  input  logic               i_p3_mrl_open,
  input  logic               i_p3_power_fault,
  output logic               o_p3_power_on,
  output logic [        1:0] o_p3_attn_ind,
  output logic [        1:0] o_p3_power_ind,

  // Port 4
  input  logic               i_p4_rx_valid,
  output logic               o_p4_rx_ready,
  input  logic [DN_BITS-1:0] i_p4_rx_data,
  input  logic [  DN_DW-1:0] i_p4_rx_dwen,
  input  logic               i_p4_rx_sop,
  input  logic               i_p4_rx_eop,
  output logic               o_p4_tx_valid,
  input  logic               i_p4_tx_ready,
  output logic [DN_BITS-1:0] o_p4_tx_data,
  output logic [  DN_DW-1:0] o_p4_tx_dwen,
  output logic               o_p4_tx_sop,
  output logic               o_p4_tx_eop,
  output logic [HCRED_W-1:0] o_p4_cl_ph,
  output logic [DCRED_W-1:0] o_p4_cl_pd,
  output logic [HCRED_W-1:0] o_p4_cl_nph,
  output logic [DCRED_W-1:0] o_p4_cl_npd,
  output logic [HCRED_W-1:0] o_p4_cl_cplh,
  output logic [DCRED_W-1:0] o_p4_cl_cpld,
  output logic [        2:0] o_p4_updfc_req,
  input  logic [        2:0] i_p4_updfc_ack,
  input  logic               i_p4_pfc_valid,
  input  logic               i_p4_pfc_init,
  input  logic [        1:0] i_p4_pfc_cls,
  input  logic [HCRED_W-1:0] i_p4_pfc_hdr,
  input  logic [DCRED_W-1:0] i_p4_pfc_data,
  input  logic               i_p4_link_up,
  output logic               o_p4_link_enable,
  output logic               o_p4_hot_reset,
  input  logic               i_p4_attn_button,
  input  logic               i_p4_presence,
  input  logic               i_p4_mrl_open,
  input  logic               i_p4_power_fault,
  output logic               o_p4_power_on,
  output logic [        1:0] o_p4_attn_ind,
  output logic [        1:0] o_p4_power_ind
);

  localparam int NW = NUM_PORTS + 1;  // cell writers and enqueuers

  // ===========================================================================
  // Port bundles
  // ===========================================================================
  logic [NUM_PORTS-1:0]                           rx_valid;
  logic [NUM_PORTS-1:0]                           rx_ready;
  logic [NUM_PORTS-1:0]                           rx_sop;
  logic [NUM_PORTS-1:0]                           rx_eop;
  logic [  UP_BITS-1:0]                           up_rx_data;
  logic [    UP_DW-1:0]                           up_rx_dwen;
  logic [NUM_PORTS-2:0][DN_BITS-1:0]              dn_rx_data;
  logic [NUM_PORTS-2:0][  DN_DW-1:0]              dn_rx_dwen;

  logic [NUM_PORTS-1:0]                           tx_valid;
  logic [NUM_PORTS-1:0]                           tx_ready;
  logic [NUM_PORTS-1:0]                           tx_sop;
  logic [NUM_PORTS-1:0]                           tx_eop;
  logic [  UP_BITS-1:0]                           up_tx_data;
  logic [    UP_DW-1:0]                           up_tx_dwen;
  logic [NUM_PORTS-2:0][DN_BITS-1:0]              dn_tx_data;
  logic [NUM_PORTS-2:0][  DN_DW-1:0]              dn_tx_dwen;

  logic [NUM_PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] cl_hdr;
  logic [NUM_PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] cl_data;
  logic [NUM_PORTS-1:0][NUM_CLS-1:0]              upd_req;
  logic [NUM_PORTS-1:0][NUM_CLS-1:0]              upd_ack;
  logic [NUM_PORTS-1:0]                           pfc_valid;
  logic [NUM_PORTS-1:0]                           pfc_init;
  logic [NUM_PORTS-1:0][        1:0]              pfc_cls;
  logic [NUM_PORTS-1:0][HCRED_W-1:0]              pfc_hdr;
  logic [NUM_PORTS-1:0][DCRED_W-1:0]              pfc_data;
  logic [NUM_PORTS-1:0]                           link_up;
  logic [NUM_PORTS-1:0]                           link_enable;
  logic [NUM_PORTS-1:0]                           link_live;
  logic [NUM_PORTS-1:0]                           link_stale;
  logic [NUM_PORTS-1:0]                           hot_reset;

  // Slot signals, ports 1 to 4
  logic [NUM_PORTS-1:1]                           attn_button;
  logic [NUM_PORTS-1:1]                           presence;
  logic [NUM_PORTS-1:1]                           mrl_open;
  logic [NUM_PORTS-1:1]                           power_fault;
  logic [NUM_PORTS-1:1]                           power_on;
  logic [NUM_PORTS-1:1][        1:0]              attn_ind;
  logic [NUM_PORTS-1:1][        1:0]              power_ind;
  logic                                           hot_reset_unused;

  assign rx_valid[0]      = i_p0_rx_valid;
  assign o_p0_rx_ready    = rx_ready[0];
  assign rx_sop[0]        = i_p0_rx_sop;
  assign rx_eop[0]        = i_p0_rx_eop;
  assign o_p0_tx_valid    = tx_valid[0];
  assign tx_ready[0]      = i_p0_tx_ready;
  assign o_p0_tx_sop      = tx_sop[0];
  assign o_p0_tx_eop      = tx_eop[0];
  assign o_p0_cl_ph       = cl_hdr[0][CLS_P];
  assign o_p0_cl_pd       = cl_data[0][CLS_P];
  assign o_p0_cl_nph      = cl_hdr[0][CLS_NP];
  assign o_p0_cl_npd      = cl_data[0][CLS_NP];
  assign o_p0_cl_cplh     = cl_hdr[0][CLS_CPL];
  assign o_p0_cl_cpld     = cl_data[0][CLS_CPL];
  assign o_p0_updfc_req   = upd_req[0];
  assign upd_ack[0]       = i_p0_updfc_ack;
  assign pfc_valid[0]     = i_p0_pfc_valid && !link_stale[0];
  assign pfc_init[0]      = i_p0_pfc_init;
  assign pfc_cls[0]       = i_p0_pfc_cls;
  assign pfc_hdr[0]       = i_p0_pfc_hdr;
  assign pfc_data[0]      = i_p0_pfc_data;
  assign link_up[0]       = i_p0_link_up;
  assign o_p0_link_enable = link_enable[0];

  // The upstream bridge has no hot-reset output of its own
  assign hot_reset_unused = hot_reset[0];

  assign up_rx_data       = i_p0_rx_data;
  assign up_rx_dwen       = i_p0_rx_dwen;
  assign o_p0_tx_data     = up_tx_data;
  assign o_p0_tx_dwen     = up_tx_dwen;

  assign rx_valid[1]      = i_p1_rx_valid;
  assign o_p1_rx_ready    = rx_ready[1];
  assign rx_sop[1]        = i_p1_rx_sop;
  assign rx_eop[1]        = i_p1_rx_eop;
  assign o_p1_tx_valid    = tx_valid[1];
  assign tx_ready[1]      = i_p1_tx_ready;
  assign o_p1_tx_sop      = tx_sop[1];
  assign o_p1_tx_eop      = tx_eop[1];
  assign o_p1_cl_ph       = cl_hdr[1][CLS_P];
  assign o_p1_cl_pd       = cl_data[1][CLS_P];
  assign o_p1_cl_nph      = cl_hdr[1][CLS_NP];
  assign o_p1_cl_npd      = cl_data[1][CLS_NP];
  assign o_p1_cl_cplh     = cl_hdr[1][CLS_CPL];
  assign o_p1_cl_cpld     = cl_data[1][CLS_CPL];
  assign o_p1_updfc_req   = upd_req[1];
  assign upd_ack[1]       = i_p1_updfc_ack;
  assign pfc_valid[1]     = i_p1_pfc_valid && !link_stale[1];
  assign pfc_init[1]      = i_p1_pfc_init;
  assign pfc_cls[1]       = i_p1_pfc_cls;
  assign pfc_hdr[1]       = i_p1_pfc_hdr;
  assign pfc_data[1]      = i_p1_pfc_data;
  assign link_up[1]       = i_p1_link_up;
  assign o_p1_link_enable = link_enable[1];

  assign dn_rx_data[0]    = i_p1_rx_data;
  assign dn_rx_dwen[0]    = i_p1_rx_dwen;
  assign o_p1_tx_data     = dn_tx_data[0];
  assign o_p1_tx_dwen     = dn_tx_dwen[0];
  assign o_p1_hot_reset   = hot_reset[1];
  assign attn_button[1]   = i_p1_attn_button;
  assign presence[1]      = i_p1_presence;
  assign mrl_open[1]      = i_p1_mrl_open;
  assign power_fault[1]   = i_p1_power_fault;
  assign o_p1_power_on    = power_on[1];
  assign o_p1_attn_ind    = attn_ind[1];
  assign o_p1_power_ind   = power_ind[1];

  assign rx_valid[2]      = i_p2_rx_valid;
  assign o_p2_rx_ready    = rx_ready[2];
  assign rx_sop[2]        = i_p2_rx_sop;
  assign rx_eop[2]        = i_p2_rx_eop;
  assign o_p2_tx_valid    = tx_valid[2];
  assign tx_ready[2]      = i_p2_tx_ready;
  assign o_p2_tx_sop      = tx_sop[2];
  assign o_p2_tx_eop      = tx_eop[2];
  assign o_p2_cl_ph       = cl_hdr[2][CLS_P];
  assign o_p2_cl_pd       = cl_data[2][CLS_P];
  assign o_p2_cl_nph      = cl_hdr[2][CLS_NP];
  assign o_p2_cl_npd      = cl_data[2][CLS_NP];
  assign o_p2_cl_cplh     = cl_hdr[2][CLS_CPL];
  assign o_p2_cl_cpld     = cl_data[2][CLS_CPL];
  assign o_p2_updfc_req   = upd_req[2];
  assign upd_ack[2]       = i_p2_updfc_ack;
  assign pfc_valid[2]     = i_p2_pfc_valid && !link_stale[2];
  assign pfc_init[2]      = i_p2_pfc_init;
  assign pfc_cls[2]       = i_p2_pfc_cls;
  assign pfc_hdr[2]       = i_p2_pfc_hdr;
  assign pfc_data[2]      = i_p2_pfc_data;
  assign link_up[2]       = i_p2_link_up;
  assign o_p2_link_enable = link_enable[2];

  assign dn_rx_data[1]    = i_p2_rx_data;
  assign dn_rx_dwen[1]    = i_p2_rx_dwen;
  assign o_p2_tx_data     = dn_tx_data[1];
  assign o_p2_tx_dwen     = dn_tx_dwen[1];
  assign o_p2_hot_reset   = hot_reset[2];
  assign attn_button[2]   = i_p2_attn_button;
  assign presence[2]      = i_p2_presence;
  assign mrl_open[2]      = i_p2_mrl_open;
  assign power_fault[2]   = i_p2_power_fault;
  assign o_p2_power_on    = power_on[2];
  assign o_p2_attn_ind    = attn_ind[2];
  assign o_p2_power_ind   = power_ind[2];

  assign rx_valid[3]      = i_p3_rx_valid;
  assign o_p3_rx_ready    = rx_ready[3];
  assign rx_sop[3]        = i_p3_rx_sop;
  assign rx_eop[3]        = i_p3_rx_eop;
  assign o_p3_tx_valid    = tx_valid[3];
  assign tx_ready[3]      = i_p3_tx_ready;
  assign o_p3_tx_sop      = tx_sop[3];
  assign o_p3_tx_eop      = tx_eop[3];
  assign o_p3_cl_ph       = cl_hdr[3][CLS_P];
  assign o_p3_cl_pd       = cl_data[3][CLS_P];
  assign o_p3_cl_nph      = cl_hdr[3][CLS_NP];
  assign o_p3_cl_npd      = cl_data[3][CLS_NP];
  assign o_p3_cl_cplh     = cl_hdr[3][CLS_CPL];
  assign o_p3_cl_cpld     = cl_data[3][CLS_CPL];
  assign o_p3_updfc_req   = upd_req[3];
  assign upd_ack[3]       = i_p3_updfc_ack;
  assign pfc_valid[3]     = i_p3_pfc_valid && !link_stale[3];
  assign pfc_init[3]      = i_p3_pfc_init;
  assign pfc_cls[3]       = i_p3_pfc_cls;
  assign pfc_hdr[3]       = i_p3_pfc_hdr;
  assign pfc_data[3]      = i_p3_pfc_data;
  assign link_up[3]       = i_p3_link_up;
  assign o_p3_link_enable = link_enable[3];

  assign dn_rx_data[2]    = i_p3_rx_data;
  assign dn_rx_dwen[2]    = i_p3_rx_dwen;
  assign o_p3_tx_data     = dn_tx_data[2];
  assign o_p3_tx_dwen     = dn_tx_dwen[2];
  assign o_p3_hot_reset   = hot_reset[3];
  assign attn_button[3]   = i_p3_attn_button;
  assign presence[3]      = i_p3_presence;
  assign mrl_open[3]      = i_p3_mrl_open;
  assign power_fault[3]   = i_p3_power_fault;
  assign o_p3_power_on    = power_on[3];
  assign o_p3_attn_ind    = attn_ind[3];
  assign o_p3_power_ind   = power_ind[3];

  assign rx_valid[4]      = i_p4_rx_valid;
  assign o_p4_rx_ready    = rx_ready[4];
  assign rx_sop[4]        = i_p4_rx_sop;
  assign rx_eop[4]        = i_p4_rx_eop;
  assign o_p4_tx_valid    = tx_valid[4];
  assign tx_ready[4]      = i_p4_tx_ready;
  assign o_p4_tx_sop      = tx_sop[4];
  assign o_p4_tx_eop      = tx_eop[4];
  assign o_p4_cl_ph       = cl_hdr[4][CLS_P];
  assign o_p4_cl_pd       = cl_data[4][CLS_P];
  assign o_p4_cl_nph      = cl_hdr[4][CLS_NP];
  assign o_p4_cl_npd      = cl_data[4][CLS_NP];
  assign o_p4_cl_cplh     = cl_hdr[4][CLS_CPL];
  assign o_p4_cl_cpld     = cl_data[4][CLS_CPL];
  assign o_p4_updfc_req   = upd_req[4];
  assign upd_ack[4]       = i_p4_updfc_ack;
  assign pfc_valid[4]     = i_p4_pfc_valid && !link_stale[4];
  assign pfc_init[4]      = i_p4_pfc_init;
  assign pfc_cls[4]       = i_p4_pfc_cls;
  assign pfc_hdr[4]       = i_p4_pfc_hdr;
  assign pfc_data[4]      = i_p4_pfc_data;
  assign link_up[4]       = i_p4_link_up;
  assign o_p4_link_enable = link_enable[4];

  assign dn_rx_data[3]    = i_p4_rx_data;
  assign dn_rx_dwen[3]    = i_p4_rx_dwen;
  assign o_p4_tx_data     = dn_tx_data[3];
  assign o_p4_tx_dwen     = dn_tx_dwen[3];
  assign o_p4_hot_reset   = hot_reset[4];
  assign attn_button[4]   = i_p4_attn_button;
  assign presence[4]      = i_p4_presence;
  assign mrl_open[4]      = i_p4_mrl_open;
  assign power_fault[4]   = i_p4_power_fault;
  assign o_p4_power_on    = power_on[4];
  assign o_p4_attn_ind    = attn_ind[4];
  assign o_p4_power_ind   = power_ind[4];

  // ===========================================================================
  // Internal buses
  // ===========================================================================

  // Routing snapshot sources
  bridge_cfg_t     [  NUM_PORTS-1:0]                               bridge_cfg;

  // Receive credits
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0][HCRED_W-1:0] cr_hdr;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0][DCRED_W-1:0] cr_data;
  logic            [  NUM_PORTS-1:0]                               ing_ret_valid;
  logic            [  NUM_PORTS-1:0][            1:0]              ing_ret_cls;
  logic            [  NUM_PORTS-1:0][LEN_DCRED_W-1:0]              ing_ret_data;
  logic            [  NUM_PORTS-1:0]                               ing_ret_ready;

  // Cell writers, ingress ports then the local writer
  logic            [         NW-1:0][   PREALLOC-1:0][ CELL_W-1:0] pre_cell;
  logic            [         NW-1:0]                               pre_valid;
  logic            [         NW-1:0]                               wr_req;
  logic            [         NW-1:0][     CELL_W-1:0]              wr_cell;
  logic            [         NW-1:0][  CELL_BITS-1:0]              wr_data;
  link_t           [         NW-1:0]                               wr_link;
  logic            [         NW-1:0]                               wr_pop;
  logic            [         NW-1:0]                               wr_gnt;

  // Chain discard requests, ingress ports then csw_err
  logic            [         NW-1:0]                               disc_valid;
  logic            [         NW-1:0][     CELL_W-1:0]              disc_cell0;
  logic            [         NW-1:0][     CELL_W-1:0]              disc_cell1;
  logic            [         NW-1:0][ CELL_CNT_W-1:0]              disc_cells;
  logic            [         NW-1:0]                               disc_ready;

  // Enqueue, ingress ports then the local writer
  logic            [         NW-1:0]                               enq_valid;
  logic            [         NW-1:0]                               enq_ready;
  logic            [         NW-1:0][     PORT_W-1:0]              enq_port;
  logic            [         NW-1:0][            1:0]              enq_cls;
  desc_t           [         NW-1:0]                               enq_desc;

  // List heads
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0]              head_valid;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0]              head_eligible;
  desc_t           [  NUM_PORTS-1:0][    NUM_CLS-1:0]              head_desc;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0]              deq;

  // Partner credits
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0]              tx_hdr_inf;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0][HCRED_W-1:0] tx_hdr_avail;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0]              tx_data_inf;
  logic            [  NUM_PORTS-1:0][    NUM_CLS-1:0][DCRED_W-1:0] tx_data_avail;
  logic            [  NUM_PORTS-1:0]                               tx_cons_valid;
  logic            [  NUM_PORTS-1:0][            1:0]              tx_cons_cls;
  logic            [  NUM_PORTS-1:0][TLP_DCRED_W-1:0]              tx_cons_data;

  // Cell readers
  logic            [  NUM_PORTS-1:0]                               rd_req;
  rd_op_e          [  NUM_PORTS-1:0]                               rd_op;
  logic            [  NUM_PORTS-1:0][     CELL_W-1:0]              rd_cell;
  logic            [  NUM_PORTS-1:0]                               rd_gnt;
  logic            [  NUM_PORTS-1:0]                               rd_valid;
  logic            [  NUM_PORTS-1:0][  CELL_BITS-1:0]              rd_data;
  link_t           [  NUM_PORTS-1:0]                               rd_link;
  logic            [  NUM_PORTS-1:0]                               head_free;
  logic            [  NUM_PORTS-1:0][     CELL_W-1:0]              head_cell;
  logic            [  NUM_PORTS-1:0]                               head_gnt;

  // Credit return on departure
  logic            [  NUM_PORTS-1:0]                               egr_ret_valid;
  logic            [  NUM_PORTS-1:0][      SRC_W-1:0]              egr_ret_src;
  logic            [  NUM_PORTS-1:0][            1:0]              egr_ret_cls;
  logic            [  NUM_PORTS-1:0][TLP_DCRED_W-1:0]              egr_ret_data;
  logic            [  NUM_PORTS-1:0]                               egr_ret_ready;

  // Configuration requests and completions
  logic                                                            cfg_valid;
  logic                                                            cfg_ready;
  cfg_req_t                                                        cfg_req;
  logic                                                            cpl_valid;
  logic                                                            cpl_ready;
  cpl_gen_t                                                        cpl_gen;

  ing_evt_t        [  NUM_PORTS-1:0]                               ing_evt;
  logic            [       CELL_W:0]                               free_count;

  // Link-down flush
  logic            [  NUM_PORTS-1:0]                               flush;
  logic            [  NUM_PORTS-1:0]                               egr_idle;
  logic            [  NUM_PORTS-1:0]                               drop_valid;
  logic            [  NUM_PORTS-1:0][            1:0]              drop_cls;
  logic            [  NUM_PORTS-1:0]                               ur_valid;
  logic            [  NUM_PORTS-1:0]                               ur_ready;
  ur_req_t         [  NUM_PORTS-1:0]                               ur_req;
  logic            [  NUM_PORTS-1:0]                               port_empty;
  logic            [  NUM_PORTS-1:0]                               ing_busy;
  logic            [  NUM_PORTS-1:0][  NUM_PORTS-1:0]              ing_route_up;
  logic            [  NUM_PORTS-1:0]                               rx_idle;
  logic            [  NUM_PORTS-1:0]                               fc_restart;

  // Error controls, status and counters
  bridge_err_cfg_t [  NUM_PORTS-1:0]                               err_cfg;
  bridge_err_set_t [  NUM_PORTS-1:0]                               err_set;
  err_cnt_t        [  NUM_PORTS-1:0]                               err_cnt;

  // Port services
  svc_evt_t        [  NUM_PORTS-1:0]                               svc_evt;
  slot_wr_t                                                        slot_wr;
  logic            [  NUM_PORTS-1:1][           31:0]              slot_ctl;
  logic            [  NUM_PORTS-1:1]                               int_disable;
  logic            [  NUM_PORTS-1:1]                               int_pending;
  logic            [            9:0]                               captured_power;
  logic            [  NUM_PORTS-1:0][           15:0]              bridge_id;
  logic                                                            svc_msg_valid;
  logic                                                            svc_msg_ready;
  msg_gen_t                                                        svc_msg;

  // Broadcast copies, port 0 lookahead and reserve returns
  logic            [PREALLOC_UP-1:0][     CELL_W-1:0]              pre_up_cell;
  logic                                                            pre_up_valid;
  logic            [  NUM_PORTS-1:0]                               repl_ret_valid;

  // Resets
  logic                                                            rst_n_core;
  logic                                                            up_hot_reset;
  logic                                                            up_sec_reset;
  logic                                                            cfg_ur;
  logic            [  NUM_PORTS-1:0]                               sec_reset;

  // ===========================================================================
  // Core reset
  // ===========================================================================
  csw_rst u_rst (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_link_up     (link_up),
    .i_link_enable (link_enable),
    .o_rst_n_core  (rst_n_core),
    .o_up_hot_reset(up_hot_reset),
    .o_link_live   (link_live),
    .o_link_stale  (link_stale)
  );

  // Port 0 is never flushed, because its link-down resets the core
  logic flush_unused;
  assign flush_unused = flush[0];

  // Hot reset of ports 1 to 4 from their own bridge, the upstream bridge's
  // Secondary Bus Reset, or the upstream link going down
  assign hot_reset    = sec_reset | {{(NUM_PORTS - 1) {up_sec_reset || up_hot_reset}}, 1'b0};

  // ===========================================================================
  // Ingress
  // ===========================================================================
  csw_ingress #(
    .PORT_ID(0),
    .MEMBERS(1),
    .BEAT_DW(UP_DW)
  ) u_ingress_up (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_core),
    .i_rx_valid      (rx_valid[0]),
    .o_rx_ready      (rx_ready[0]),
    .i_rx_data       (up_rx_data),
    .i_rx_dwen       (up_rx_dwen),
    .i_rx_sop        (rx_sop[0]),
    .i_rx_eop        (rx_eop[0]),
    .i_bridge_cfg    (bridge_cfg),
    .i_port_up       (link_live),
    .i_cl_hdr        (cl_hdr[0]),
    .i_cl_data       (cl_data[0]),
    .o_cr_hdr        (cr_hdr[0]),
    .o_cr_data       (cr_data[0]),
    .o_ret_valid     (ing_ret_valid[0]),
    .o_ret_cls       (ing_ret_cls[0]),
    .o_ret_data      (ing_ret_data[0]),
    .i_ret_ready     (ing_ret_ready[0]),
    .i_pre_cell      (pre_cell[0]),
    .i_pre_valid     (pre_valid[0]),
    .i_pre_up_cell   (pre_up_cell),
    .i_pre_up_valid  (pre_up_valid),
    .o_wr_req        (wr_req[0]),
    .o_wr_cell       (wr_cell[0]),
    .o_wr_data       (wr_data[0]),
    .o_wr_link       (wr_link[0]),
    .o_wr_pop        (wr_pop[0]),
    .i_wr_gnt        (wr_gnt[0]),
    .o_disc_valid    (disc_valid[0]),
    .o_disc_cell0    (disc_cell0[0]),
    .o_disc_cell1    (disc_cell1[0]),
    .o_disc_cells    (disc_cells[0]),
    .i_disc_ready    (disc_ready[0]),
    .o_enq_valid     (enq_valid[0]),
    .i_enq_ready     (enq_ready[0]),
    .o_enq_port      (enq_port[0]),
    .o_enq_cls       (enq_cls[0]),
    .o_enq_desc      (enq_desc[0]),
    .o_cfg_valid     (cfg_valid),
    .i_cfg_ready     (cfg_ready),
    .o_cfg_req       (cfg_req),
    .o_evt           (ing_evt[0]),
    .o_svc_evt       (svc_evt[0]),
    .i_repl_ret_valid(repl_ret_valid),
    .i_repl_ret_cells(egr_ret_data),
    .o_busy          (ing_busy[0]),
    .o_route_up      (ing_route_up[0])
  );

  // Ports 1 and 2, and ports 3 and 4, share one header decoder per pair
  for (genvar p = 1; p < NUM_PORTS; p += 2) begin : g_ingress_pair
    logic     cfg_valid_unused;
    cfg_req_t cfg_req_unused;

    csw_ingress #(
      .PORT_ID(p),
      .MEMBERS(2),
      .BEAT_DW(DN_DW)
    ) u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_core),
      .i_rx_valid      (rx_valid[p+1:p]),
      .o_rx_ready      (rx_ready[p+1:p]),
      .i_rx_data       (dn_rx_data[p:p-1]),
      .i_rx_dwen       (dn_rx_dwen[p:p-1]),
      .i_rx_sop        (rx_sop[p+1:p]),
      .i_rx_eop        (rx_eop[p+1:p]),
      .i_bridge_cfg    (bridge_cfg),
      .i_port_up       (link_live),
      .i_cl_hdr        (cl_hdr[p+1:p]),
      .i_cl_data       (cl_data[p+1:p]),
      .o_cr_hdr        (cr_hdr[p+1:p]),
      .o_cr_data       (cr_data[p+1:p]),
      .o_ret_valid     (ing_ret_valid[p+1:p]),
      .o_ret_cls       (ing_ret_cls[p+1:p]),
      .o_ret_data      (ing_ret_data[p+1:p]),
      .i_ret_ready     (ing_ret_ready[p+1:p]),
      .i_pre_cell      (pre_cell[p+1:p]),
      .i_pre_valid     (pre_valid[p+1:p]),
      .i_pre_up_cell   ('0),
      .i_pre_up_valid  (1'b0),
      .o_wr_req        (wr_req[p+1:p]),
      .o_wr_cell       (wr_cell[p+1:p]),
      .o_wr_data       (wr_data[p+1:p]),
      .o_wr_link       (wr_link[p+1:p]),
      .o_wr_pop        (wr_pop[p+1:p]),
      .i_wr_gnt        (wr_gnt[p+1:p]),
      .o_disc_valid    (disc_valid[p+1:p]),
      .o_disc_cell0    (disc_cell0[p+1:p]),
      .o_disc_cell1    (disc_cell1[p+1:p]),
      .o_disc_cells    (disc_cells[p+1:p]),
      .i_disc_ready    (disc_ready[p+1:p]),
      .o_enq_valid     (enq_valid[p+1:p]),
      .i_enq_ready     (enq_ready[p+1:p]),
      .o_enq_port      (enq_port[p+1:p]),
      .o_enq_cls       (enq_cls[p+1:p]),
      .o_enq_desc      (enq_desc[p+1:p]),
      .o_cfg_valid     (cfg_valid_unused),
      .i_cfg_ready     (1'b0),
      .o_cfg_req       (cfg_req_unused),
      .o_evt           (ing_evt[p+1:p]),
      .o_svc_evt       (svc_evt[p+1:p]),
      .i_repl_ret_valid('0),
      .i_repl_ret_cells('0),
      .o_busy          (ing_busy[p+1:p]),
      .o_route_up      (ing_route_up[p+1:p])
    );
  end

  // ===========================================================================
  // Shared store
  // ===========================================================================
  csw_store #(
    .PORTS(NUM_PORTS),
    .CELLS(NUM_CELLS),
    .BANKS(NUM_BANKS)
  ) u_store (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n_core),
    .o_pre_cell    (pre_cell),
    .o_pre_valid   (pre_valid),
    .o_pre_up_cell (pre_up_cell),
    .o_pre_up_valid(pre_up_valid),
    .i_wr_req      (wr_req),
    .i_wr_cell     (wr_cell),
    .i_wr_data     (wr_data),
    .i_wr_link     (wr_link),
    .i_wr_pop      (wr_pop),
    .o_wr_gnt      (wr_gnt),
    .i_rd_req      (rd_req),
    .i_rd_op       (rd_op),
    .i_rd_cell     (rd_cell),
    .o_rd_gnt      (rd_gnt),
    .o_rd_valid    (rd_valid),
    .o_rd_data     (rd_data),
    .o_rd_link     (rd_link),
    .i_head_free   (head_free),
    .i_head_cell   (head_cell),
    .o_head_gnt    (head_gnt),
    .i_disc_valid  (disc_valid),
    .i_disc_cell0  (disc_cell0),
    .i_disc_cell1  (disc_cell1),
    .i_disc_cells  (disc_cells),
    .o_disc_ready  (disc_ready),
    .o_free_count  (free_count)
  );

  // ===========================================================================
  // Ordering queues
  // ===========================================================================
  csw_queue #(
    .PORTS(NUM_PORTS),
    .CELLS(NUM_CELLS),
    .BANKS(NUM_BANKS)
  ) u_queue (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_core),
    .i_enq_valid    (enq_valid),
    .o_enq_ready    (enq_ready),
    .i_enq_port     (enq_port),
    .i_enq_cls      (enq_cls),
    .i_enq_desc     (enq_desc),
    .o_head_valid   (head_valid),
    .o_head_eligible(head_eligible),
    .o_head_desc    (head_desc),
    .i_deq          (deq),
    .o_port_empty   (port_empty)
  );

  // ===========================================================================
  // Flow control
  // ===========================================================================
  csw_fc #(
    .PORTS(NUM_PORTS)
  ) u_fc (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_core),
    .i_link_up      (link_live),
    .o_cl_hdr       (cl_hdr),
    .o_cl_data      (cl_data),
    .o_upd_req      (upd_req),
    .i_upd_ack      (upd_ack),
    .i_cr_hdr       (cr_hdr),
    .i_cr_data      (cr_data),
    .i_ing_ret_valid(ing_ret_valid),
    .i_ing_ret_cls  (ing_ret_cls),
    .i_ing_ret_data (ing_ret_data),
    .o_ing_ret_ready(ing_ret_ready),
    .i_egr_ret_valid(egr_ret_valid),
    .i_egr_ret_src  (egr_ret_src),
    .i_egr_ret_cls  (egr_ret_cls),
    .i_egr_ret_data (egr_ret_data),
    .o_egr_ret_ready(egr_ret_ready),
    .i_pfc_valid    (pfc_valid),
    .i_pfc_init     (pfc_init),
    .i_pfc_cls      (pfc_cls),
    .i_pfc_hdr      (pfc_hdr),
    .i_pfc_data     (pfc_data),
    .o_tx_hdr_inf   (tx_hdr_inf),
    .o_tx_hdr_avail (tx_hdr_avail),
    .o_tx_data_inf  (tx_data_inf),
    .o_tx_data_avail(tx_data_avail),
    .i_tx_cons_valid(tx_cons_valid),
    .i_tx_cons_cls  (tx_cons_cls),
    .i_tx_cons_data (tx_cons_data),
    .o_rx_idle      (rx_idle),
    .i_restart      (fc_restart),
    .i_ing_busy     (ing_busy)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================
  csw_egress #(
    .PORT_ID(0),
    .BEAT_DW(UP_DW)
  ) u_egress_up (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_core),
    .i_head_valid   (head_valid[0]),
    .i_head_eligible(head_eligible[0]),
    .i_head_desc    (head_desc[0]),
    .o_deq          (deq[0]),
    .i_tx_hdr_inf   (tx_hdr_inf[0]),
    .i_tx_hdr_avail (tx_hdr_avail[0]),
    .i_tx_data_inf  (tx_data_inf[0]),
    .i_tx_data_avail(tx_data_avail[0]),
    .o_tx_cons_valid(tx_cons_valid[0]),
    .o_tx_cons_cls  (tx_cons_cls[0]),
    .o_tx_cons_data (tx_cons_data[0]),
    .o_rd_req       (rd_req[0]),
    .o_rd_op        (rd_op[0]),
    .o_rd_cell      (rd_cell[0]),
    .i_rd_gnt       (rd_gnt[0]),
    .i_rd_valid     (rd_valid[0]),
    .i_rd_data      (rd_data[0]),
    .i_rd_link      (rd_link[0]),
    .o_head_free    (head_free[0]),
    .o_head_cell    (head_cell[0]),
    .i_head_gnt     (head_gnt[0]),
    .o_ret_valid    (egr_ret_valid[0]),
    .o_ret_src      (egr_ret_src[0]),
    .o_ret_cls      (egr_ret_cls[0]),
    .o_ret_data     (egr_ret_data[0]),
    .i_ret_ready    (egr_ret_ready[0]),
    .i_link_up      (link_live[0]),
    .o_tx_valid     (tx_valid[0]),
    .i_tx_ready     (tx_ready[0]),
    .o_tx_data      (up_tx_data),
    .o_tx_dwen      (up_tx_dwen),
    .o_tx_sop       (tx_sop[0]),
    .o_tx_eop       (tx_eop[0]),
    .i_flush        (1'b0),
    .o_idle         (egr_idle[0]),
    .o_drop_valid   (drop_valid[0]),
    .o_drop_cls     (drop_cls[0]),
    .o_ur_valid     (ur_valid[0]),
    .i_ur_ready     (ur_ready[0]),
    .o_ur           (ur_req[0])
  );

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_egress_dn
    csw_egress #(
      .PORT_ID(p),
      .BEAT_DW(DN_DW)
    ) u_egress (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_core),
      .i_head_valid   (head_valid[p]),
      .i_head_eligible(head_eligible[p]),
      .i_head_desc    (head_desc[p]),
      .o_deq          (deq[p]),
      .i_tx_hdr_inf   (tx_hdr_inf[p]),
      .i_tx_hdr_avail (tx_hdr_avail[p]),
      .i_tx_data_inf  (tx_data_inf[p]),
      .i_tx_data_avail(tx_data_avail[p]),
      .o_tx_cons_valid(tx_cons_valid[p]),
      .o_tx_cons_cls  (tx_cons_cls[p]),
      .o_tx_cons_data (tx_cons_data[p]),
      .o_rd_req       (rd_req[p]),
      .o_rd_op        (rd_op[p]),
      .o_rd_cell      (rd_cell[p]),
      .i_rd_gnt       (rd_gnt[p]),
      .i_rd_valid     (rd_valid[p]),
      .i_rd_data      (rd_data[p]),
      .i_rd_link      (rd_link[p]),
      .o_head_free    (head_free[p]),
      .o_head_cell    (head_cell[p]),
      .i_head_gnt     (head_gnt[p]),
      .o_ret_valid    (egr_ret_valid[p]),
      .o_ret_src      (egr_ret_src[p]),
      .o_ret_cls      (egr_ret_cls[p]),
      .o_ret_data     (egr_ret_data[p]),
      .i_ret_ready    (egr_ret_ready[p]),
      .i_link_up      (link_live[p]),
      .o_tx_valid     (tx_valid[p]),
      .i_tx_ready     (tx_ready[p]),
      .o_tx_data      (dn_tx_data[p-1]),
      .o_tx_dwen      (dn_tx_dwen[p-1]),
      .o_tx_sop       (tx_sop[p]),
      .o_tx_eop       (tx_eop[p]),
      .i_flush        (flush[p]),
      .o_idle         (egr_idle[p]),
      .o_drop_valid   (drop_valid[p]),
      .o_drop_cls     (drop_cls[p]),
      .o_ur_valid     (ur_valid[p]),
      .i_ur_ready     (ur_ready[p]),
      .o_ur           (ur_req[p])
    );
  end

  // ===========================================================================
  // Configuration space
  // ===========================================================================
  csw_cfg #(
    .HOTPLUG_EN(HOTPLUG_EN),
    .INTX_EN   (INTX_EN)
  ) u_cfg (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_core),
    .i_sticky_rst_n  (i_rst_n),
    .i_req_valid     (cfg_valid),
    .o_req_ready     (cfg_ready),
    .i_req           (cfg_req),
    .o_cpl_valid     (cpl_valid),
    .i_cpl_ready     (cpl_ready),
    .o_cpl           (cpl_gen),
    .i_link_up       (link_live),
    .o_bridge_cfg    (bridge_cfg),
    .o_hot_reset     (sec_reset),
    .o_up_sec_reset  (up_sec_reset),
    .o_ur_evt        (cfg_ur),
    .o_err_cfg       (err_cfg),
    .i_err_set       (err_set),
    .i_err_cnt       (err_cnt),
    .o_slot_wr       (slot_wr),
    .i_slot_ctl      (slot_ctl),
    .o_int_disable   (int_disable),
    .i_int_pending   (int_pending),
    .i_captured_power(captured_power)
  );

  // ===========================================================================
  // Port services
  // ===========================================================================
  logic [NUM_PORTS-1:0] repl_src;
  logic [NUM_PORTS-1:0] local_src;
  logic [NUM_PORTS-1:0] local_ret;

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bridge_id
    assign bridge_id[b] = err_cfg[b].bdf;
    assign repl_src[b]  = (egr_ret_src[b] == SRC_REPL);
    assign local_src[b] = (egr_ret_src[b] == SRC_LOCAL);
  end

  // A local TLP leaving port k (k = 1 to 4) is that port's slot power message
  assign local_ret = egr_ret_valid & egr_ret_ready & local_src;

  logic unused_local_ret;
  assign unused_local_ret = local_ret[0];

  // A broadcast copy returns its cells to ingress 0's reserve
  assign repl_ret_valid   = egr_ret_valid & egr_ret_ready & repl_src;

  csw_svc #(
    .HOTPLUG_EN(HOTPLUG_EN),
    .INTX_EN   (INTX_EN)
  ) u_svc (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_core),
    .i_svc_evt       (svc_evt),
    .i_link_up       (link_live),
    .i_attn_button   (attn_button),
    .i_presence      (presence),
    .i_mrl_open      (mrl_open),
    .i_power_fault   (power_fault),
    .o_power_on      (power_on),
    .o_attn_ind      (attn_ind),
    .o_power_ind     (power_ind),
    .i_slot_wr       (slot_wr),
    .o_slot_ctl      (slot_ctl),
    .i_int_disable   (int_disable),
    .o_int_pending   (int_pending),
    .o_captured_power(captured_power),
    .i_bridge_id     (bridge_id),
    .i_local_ret     (local_ret[NUM_PORTS-1:1]),
    .o_msg_valid     (svc_msg_valid),
    .i_msg_ready     (svc_msg_ready),
    .o_msg           (svc_msg)
  );

  // ===========================================================================
  // Local writer, link enables and error events
  // ===========================================================================
  csw_err u_err (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_core),
    .i_sticky_rst_n (i_rst_n),
    .i_cpl_valid    (cpl_valid),
    .o_cpl_ready    (cpl_ready),
    .i_cpl          (cpl_gen),
    .i_pre_cell     (pre_cell[NUM_PORTS]),
    .i_pre_valid    (pre_valid[NUM_PORTS]),
    .o_wr_req       (wr_req[NUM_PORTS]),
    .o_wr_cell      (wr_cell[NUM_PORTS]),
    .o_wr_data      (wr_data[NUM_PORTS]),
    .o_wr_link      (wr_link[NUM_PORTS]),
    .o_wr_pop       (wr_pop[NUM_PORTS]),
    .i_wr_gnt       (wr_gnt[NUM_PORTS]),
    .o_disc_valid   (disc_valid[NUM_PORTS]),
    .o_disc_cell0   (disc_cell0[NUM_PORTS]),
    .o_disc_cell1   (disc_cell1[NUM_PORTS]),
    .o_disc_cells   (disc_cells[NUM_PORTS]),
    .i_disc_ready   (disc_ready[NUM_PORTS]),
    .o_enq_valid    (enq_valid[NUM_PORTS]),
    .i_enq_ready    (enq_ready[NUM_PORTS]),
    .o_enq_port     (enq_port[NUM_PORTS]),
    .o_enq_cls      (enq_cls[NUM_PORTS]),
    .o_enq_desc     (enq_desc[NUM_PORTS]),
    .i_egr_ret_valid(egr_ret_valid & egr_ret_ready),
    .i_egr_ret_src  (egr_ret_src),
    .i_egr_ret_data (egr_ret_data),
    .i_ing_evt      (ing_evt),
    .i_cfg_ur       (cfg_ur),
    .i_free_count   (free_count),
    .i_link_up      (link_up),
    .i_link_live    (link_live),
    .o_link_enable  (link_enable),
    .i_ur_valid     (ur_valid),
    .o_ur_ready     (ur_ready),
    .i_ur           (ur_req),
    .i_drop_valid   (drop_valid),
    .i_drop_cls     (drop_cls),
    .o_flush        (flush),
    .i_egr_idle     (egr_idle),
    .i_port_empty   (port_empty),
    .i_ing_busy     (ing_busy),
    .i_ing_route_up (ing_route_up),
    .i_rx_idle      (rx_idle),
    .o_fc_restart   (fc_restart),
    .i_err_cfg      (err_cfg),
    .o_err_set      (err_set),
    .o_err_cnt      (err_cnt),
    .i_svc_msg_valid(svc_msg_valid),
    .o_svc_msg_ready(svc_msg_ready),
    .i_svc_msg      (svc_msg)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_enable_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> link_enable == '0);
  a_rx_closed_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rx_ready & ~link_live) == '0);
  a_tx_quiet_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tx_valid & ~link_live) == '0);
  a_rx_closed_in_reset :
  assert property (@(posedge i_clk) !rst_n_core |-> rx_ready == '0);
  a_enable_low_in_core_reset :
  assert property (@(posedge i_clk) !rst_n_core |-> link_enable == '0);
  a_restart_rx_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n_core) (fc_restart & ~rx_idle) == '0);
  a_hot_reset_up_down :
  assert property (@(posedge i_clk)
    up_hot_reset |-> (hot_reset[NUM_PORTS-1:1] == '1) && !rst_n_core);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stale_chk
    a_stale_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_stale[p] |-> !rx_ready[p] && !tx_valid[p] && (upd_req[p] == '0));
  end
`endif

endmodule
