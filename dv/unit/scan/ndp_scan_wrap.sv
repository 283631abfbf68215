// Flat ports around ndp_scan for the unit testbench.
module ndp_scan_wrap
  import ndp_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [$bits(cfg_t)-1:0]             cfg,

  // ENGINE COMMANDS
  input  logic [ENGINES-1:0]                  cmd_valid,
  output logic [ENGINES-1:0]                  cmd_ready,
  input  logic [ENGINES*$bits(eng_cmd_t)-1:0] cmd_data,
  output logic [ENGINES-1:0]                  done_valid,
  input  logic [ENGINES-1:0]                  done_ready,
  output logic [ENGINES*$bits(scan_dir_t)-1:0] done_ctx,
  output logic [ENGINES-1:0]                  release_dir,

  // PACKET BUFFER READS
  output logic                                rd_req_valid,
  input  logic                                rd_req_ready,
  output logic [CELL_W-1:0]                   rd_req_cell,
  output logic [1:0]                          rd_req_beat,
  output logic [ENGINE_W-1:0]                 rd_req_tag,
  input  logic                                rd_rsp_valid,
  input  logic [DATA_W-1:0]                   rd_rsp_data,
  input  logic [CELL_W-1:0]                   rd_rsp_next,
  input  logic [ENGINE_W-1:0]                 rd_rsp_tag,

  // VERDICTS
  output logic                                verdict_valid,
  input  logic                                verdict_ready,
  output logic [$bits(verdict_t)-1:0]         verdict_data,

  // TABLE WRITES
  input  logic                                tab_wr_valid,
  input  logic [2:0]                          tab_wr_sel,
  input  logic [11:0]                         tab_wr_index,
  input  logic [DATA_W-1:0]                   tab_wr_data,
  input  logic                                tab_pause_req,
  input  logic                                tab_swap,
  output logic                                tab_paused,

  output logic                                restart_evt
);
  ndp_eng_if                       eng (.clk, .rst_n);
  ndp_pbuf_rd_if #(.TAG_W(ENGINE_W)) pbuf_rd (.clk, .rst_n);
  ndp_hs_if #(.T(verdict_t))       verdict (.clk, .rst_n);
  ndp_tab_if                       tab (.clk, .rst_n);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign eng.cmd[e] = eng_cmd_t'(cmd_data[e*$bits(eng_cmd_t) +: $bits(eng_cmd_t)]);
    assign done_ctx[e*$bits(scan_dir_t) +: $bits(scan_dir_t)] = eng.done_ctx[e];
  end
  assign eng.cmd_valid  = cmd_valid;
  assign cmd_ready      = eng.cmd_ready;
  assign done_valid     = eng.done_valid;
  assign eng.done_ready = done_ready;
  assign release_dir    = eng.release_dir;

  assign rd_req_valid      = pbuf_rd.req_valid;
  assign rd_req_cell       = pbuf_rd.req_cell;
  assign rd_req_beat       = pbuf_rd.req_beat;
  assign rd_req_tag        = pbuf_rd.req_tag;
  assign pbuf_rd.req_ready = rd_req_ready;
  assign pbuf_rd.rsp_valid = rd_rsp_valid;
  assign pbuf_rd.rsp_data  = rd_rsp_data;
  assign pbuf_rd.rsp_next  = rd_rsp_next;
  assign pbuf_rd.rsp_tag   = rd_rsp_tag;

  assign verdict_valid = verdict.valid;
  assign verdict_data  = verdict.data;
  assign verdict.ready = verdict_ready;

  assign tab.wr_valid  = tab_wr_valid;
  assign tab.wr_sel    = tab_sel_e'(tab_wr_sel);
  assign tab.wr_index  = tab_wr_index;
  assign tab.wr_data   = tab_wr_data;
  assign tab.pause_req = tab_pause_req;
  assign tab.swap      = tab_swap;
  // The testbench plays the loader, whose view is the configuration it drives.
  cfg_t cfg_fields;
  assign cfg_fields      = cfg_t'(cfg);
  assign tab.generation  = cfg_fields.generation;
  assign tab.start_state = cfg_fields.start_state;
  assign tab_paused    = tab.paused;

  ndp_scan u_scan (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg_t'(cfg)),
    .eng        (eng),
    .pbuf_rd    (pbuf_rd),
    .verdict    (verdict),
    .tab        (tab),
    .restart_evt(restart_evt)
  );
endmodule
