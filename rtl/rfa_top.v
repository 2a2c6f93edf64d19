// Ribbonfish-AMO far-atomics unit for one home-node slice.
module rfa_top #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1,
    parameter integer RSP_CREDITS = 8,
    parameter integer EVT_CREDITS = 4,
    parameter integer HREQ_CREDITS = 4,
    parameter integer SNPRSP_CREDITS = 4
) (
    input  wire         clk,
    input  wire         rst_n,

    // REQUESTS FROM THE MESH
    input  wire         s_req_valid,
    input  wire [337:0] s_req_flit,
    input  wire [10:0]  s_req_par,
    output wire         s_req_credit,

    // RESPONSES TO THE MESH
    output wire         m_rsp_valid,
    output wire [145:0] m_rsp_flit,
    output wire [4:0]   m_rsp_par,
    input  wire         m_rsp_credit,

    // WAKE AND BARRIER EVENTS
    output wire         m_evt_valid,
    output wire [24:0]  m_evt_flit,
    output wire [0:0]   m_evt_par,
    input  wire         m_evt_credit,

    // REQUESTS TO THE HOME NODE
    output wire         m_hreq_valid,
    output wire [314:0] m_hreq_flit,
    output wire [9:0]   m_hreq_par,
    input  wire         m_hreq_credit,

    // GRANTS FROM THE HOME NODE
    input  wire         s_hgnt_valid,
    input  wire [266:0] s_hgnt_flit,
    input  wire [8:0]   s_hgnt_par,
    output wire         s_hgnt_credit,

    // SNOOPS FROM THE HOME NODE
    input  wire         s_snp_valid,
    input  wire [54:0]  s_snp_flit,
    input  wire [1:0]   s_snp_par,
    output wire         s_snp_credit,

    // SNOOP RESPONSES TO THE HOME NODE
    output wire         m_snprsp_valid,
    output wire [270:0] m_snprsp_flit,
    output wire [8:0]   m_snprsp_par,
    input  wire         m_snprsp_credit,

    // APB4 CONFIGURATION
    input  wire         s_apb_psel,
    input  wire         s_apb_penable,
    input  wire         s_apb_pwrite,
    input  wire [11:0]  s_apb_paddr,
    input  wire [31:0]  s_apb_pwdata,
    input  wire [3:0]   s_apb_pstrb,
    input  wire [2:0]   s_apb_pprot,
    output wire [31:0]  s_apb_prdata,
    output wire         s_apb_pready,
    output wire         s_apb_pslverr,

    output wire         irq
);

`include "rfa_defs.vh"

  // UNITS NOT BUILT YET
  // The request, home and event paths are driven idle, as the build without
  // the units would drive them, and APB answers every access with PSLVERR.
  assign s_req_credit = 1'b0;
  assign m_rsp_valid = 1'b0;
  assign m_rsp_flit = {RFA_RSP_W{1'b0}};
  assign m_rsp_par = {RFA_RSP_PAR_W{1'b0}};
  assign m_evt_valid = 1'b0;
  assign m_evt_flit = {RFA_EVT_W{1'b0}};
  assign m_evt_par = {RFA_EVT_PAR_W{1'b0}};
  assign m_hreq_valid = 1'b0;
  assign m_hreq_flit = {RFA_HREQ_W{1'b0}};
  assign m_hreq_par = {RFA_HREQ_PAR_W{1'b0}};
  assign s_hgnt_credit = 1'b0;
  assign s_snp_credit = 1'b0;
  assign m_snprsp_valid = 1'b0;
  assign m_snprsp_flit = {RFA_SNPRSP_W{1'b0}};
  assign m_snprsp_par = {RFA_SNPRSP_PAR_W{1'b0}};
  assign s_apb_prdata = 32'd0;
  assign s_apb_pready = rst_n & s_apb_psel & s_apb_penable;
  assign s_apb_pslverr = rst_n & s_apb_psel & s_apb_penable;
  assign irq = 1'b0;

endmodule
