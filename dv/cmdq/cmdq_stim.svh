// Command queue stimulus

  // Inputs of the unit, idle
  reg sched_clk_en = 1'b0;
  reg shadow_clk_en = 1'b0;
  reg [NUM_PORTS-1:0] rd_req_valid = '0;
  reg [NUM_PORTS*CHN_LR_W-1:0] rd_req_lr = '0;
  reg [NUM_PORTS*CHN_ROB_SLOT_W-1:0] rd_req_slot = '0;
  reg [NUM_PORTS-1:0] wr_req_valid = '0;
  reg [NUM_PORTS*CHN_LR_W-1:0] wr_req_lr = '0;
  reg [NUM_PORTS*CHN_LINE_W-1:0] wr_req_data = '0;
  reg [NUM_PORTS*CHN_LINE_BE_W-1:0] wr_req_be = '0;
  reg [NUM_PORTS-1:0] port_rd_hi = '0;
  reg [NUM_PORTS-1:0] port_wr_hi = '0;
  reg [NUM_PORTS-1:0] port_rd_limited = '0;
  reg [NUM_PORTS-1:0] port_wr_limited = '0;
  reg [NUM_PORTS*CHN_CP_W-1:0] cfg_port = '0;
  reg [CHN_CS_W-1:0] cfg_sched = '0;
  reg sw_armed = 1'b0;
  reg sw_swap = 1'b0;
  reg seq_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] seq_req_cd = '0;
  reg ref_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] ref_req_cd = '0;
  reg ref_wait = 1'b0;
  reg osc_req_valid = 1'b0;
  reg [CHN_CD_W-1:0] osc_req_cd = '0;
  reg [NB-1:0] ref_block_act = '0;
  reg [NB-1:0] ref_block_col = '0;
  reg pwr_hold = 1'b0;
  reg upd_hold = 1'b0;
  reg [2*NB-1:0] tm_act_ok = '0;
  reg [2*NB-1:0] tm_rd_ok = '0;
  reg [2*NB-1:0] tm_wr_ok = '0;
  reg [2*NB-1:0] tm_pre_ok = '0;
  reg [2*NB-1:0] tm_refpb_ok = '0;
  reg [2*NB-1:0] tm_rfm_ok = '0;
  reg [2*CHN_NUM_CMDS-1:0] tm_cmd_ok = '0;
  reg [NB-1:0] tm_bank_open = '0;
  reg [NB*CHN_ROW_W-1:0] tm_bank_row = '0;
  reg [1:0] tm_phase_mask = 2'b11;
  reg tm_wck_synced = 1'b1;
  reg rrb_avail = 1'b1;
  reg rrb_avail2 = 1'b1;
  reg wd_rd_en = 1'b0;
  reg [WD_ROW_W-1:0] wd_rd_row = '0;
  reg wd_release = 1'b0;
  reg [WD_ROW_W-1:0] wd_release_row = '0;

  // Configuration helpers
  task automatic set_sched(input int wr_hi, input int wr_lo, input int rd_min, input int rd_max,
                           input int wr_min, input int wr_max, input int starve,
                           input bit close_page, input bit bg_il);
    reg [CHN_CS_W-1:0] v;
    v = '0;
    v[CHN_CS_WR_HI+:CHN_CS_WM_W] = wr_hi;
    v[CHN_CS_WR_LO+:CHN_CS_WM_W] = wr_lo;
    v[CHN_CS_RD_MIN+:CHN_CS_BATCH_W] = rd_min;
    v[CHN_CS_RD_MAX+:CHN_CS_BATCH_W] = rd_max;
    v[CHN_CS_WR_MIN+:CHN_CS_BATCH_W] = wr_min;
    v[CHN_CS_WR_MAX+:CHN_CS_BATCH_W] = wr_max;
    v[CHN_CS_STARVE+:CHN_CS_STARVE_W] = starve;
    v[CHN_CS_CLOSE_PAGE] = close_page;
    v[CHN_CS_BG_INTERLEAVE] = bg_il;
    cfg_sched = v;
  endtask

  task automatic set_port(input int p, input int rd_cap, input int wr_cap, input bit lat_crit,
                          input int age_bound);
    cfg_port[p*CHN_CP_W+CHN_CP_GUARANTEED] = 1'b1;
    cfg_port[p*CHN_CP_W+CHN_CP_LAT_CRIT] = lat_crit;
    cfg_port[p*CHN_CP_W+CHN_CP_AGE_BOUND+:CHN_CP_AGE_W] = age_bound;
    cfg_port[p*CHN_CP_W+CHN_CP_RD_CAP+:CHN_CP_CAP_W] = rd_cap;
    cfg_port[p*CHN_CP_W+CHN_CP_WR_CAP+:CHN_CP_CAP_W] = wr_cap;
  endtask

  // Build a line request
  function automatic [CHN_LR_W-1:0] line_request(input int bank, input int row, input int col,
                                                 input bit bl16, input bit half);
    line_request = '0;
    line_request[CHN_LR_HALF] = half;
    line_request[CHN_LR_BL16] = bl16;
    line_request[CHN_LR_COL+:CHN_COL_W] = CHN_COL_W'(col);
    line_request[CHN_LR_ROW+:CHN_ROW_W] = CHN_ROW_W'(row);
    line_request[CHN_LR_BANK+:CHN_BANK_W] = CHN_BANK_W'(bank);
  endfunction
