// PHY interface checker

module chn_phy_if_chk #(
    parameter integer RRB_LINES = 32
) (
    clk,
    rst_n,
    iss_cd,
    upd_hold,
    ref_near,
    mr4_flight,
    pwr_awake,
    sw_own_power,
    sw_swap,
    maint_hold,
    tm_wr_lat,
    pos,
    rate_mask,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_rddata_valid,
    dfi_phyupd_req,
    dfi_phyupd_ack,
    dfi_ctrlupd_req,
    dfi_ctrlupd_ack,
    rrb_alloc,
    rrb_avail,
    rrb_overflow,
    rd_error,
    wr_late,
    beat_fifo_count,
    beat_v,
    mrr_valid,
    rd_idle
);

  `include "chn_defs.vh"

  localparam integer RETURN_LIMIT = 20;

  input wire clk;
  input wire rst_n;
  input wire [2*CHN_CD_W-1:0] iss_cd;
  input wire upd_hold;
  input wire ref_near;
  input wire mr4_flight;
  input wire pwr_awake;
  input wire sw_own_power;
  input wire sw_swap;
  input wire maint_hold;
  input wire [CHN_TP_W-1:0] tm_wr_lat;
  input wire [7:0] pos;
  input wire [1:0] rate_mask;
  input wire [1:0] dfi_wrdata_en;
  input wire [1:0] dfi_rddata_en;
  input wire [1:0] dfi_rddata_valid;
  input wire dfi_phyupd_req;
  input wire dfi_phyupd_ack;
  input wire dfi_ctrlupd_req;
  input wire dfi_ctrlupd_ack;
  input wire rrb_alloc;
  input wire rrb_avail;
  input wire rrb_overflow;
  input wire rd_error;
  input wire wr_late;
  input wire [6:0] beat_fifo_count;
  input wire [1:0] beat_v;
  input wire mrr_valid;
  input wire rd_idle;

  wire any_cmd = iss_cd[CHN_CD_V] | iss_cd[CHN_CD_W+CHN_CD_V];

  // No command inside an update window. A command issues from the issue register in the cycle
  // after its pick, which the hold stops from its first cycle on.
  logic upd_hold_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upd_hold_q <= 1'b0;
    else upd_hold_q <= upd_hold;
  end

  a_no_cmd_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_hold_q |-> !any_cmd)
  else $error("phy_if: command issued while upd_hold");

  // A read is issued only with a free return line, and the buffer never overflows
  a_rrb_space :
  assert property (@(posedge clk) disable iff (!rst_n) rrb_alloc |-> rrb_avail)
  else $error("phy_if: read issued without a free return line");

  a_rrb_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !rrb_overflow)
  else $error("phy_if: read return buffer overflow");

  // Every returned beat belongs to an enabled slot
  a_beat_matched :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_error)
  else $error("phy_if: read beat without an enabled slot");

  // Every enabled slot gets its beat within the PHY's return limit
  int unsigned wait_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= 0;
    end else if (beat_fifo_count == 0 || |dfi_rddata_valid) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  a_beat_returned :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= RETURN_LIMIT)
  else $error("phy_if: enabled read slot without a beat");

  // Write data on exactly the slots PHYWRDATA after each WR
  bit expect_slot[int];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_slot.delete();
    end else begin
      for (int q = 0; q < 2; q++) begin
        logic [CHN_CD_W-1:0] cd;
        int first;
        cd = iss_cd[q*CHN_CD_W+:CHN_CD_W];
        if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_WR) begin
          first = pos + q + tm_wr_lat;
          expect_slot[first%256] = 1;
          expect_slot[(first+1)%256] = 1;
          if (!cd[CHN_CD_BL16]) begin
            expect_slot[(first+4)%256] = 1;
            expect_slot[(first+5)%256] = 1;
          end
        end
      end
    end
  end

  // DFI data of a cycle belongs to the previous cycle's position
  logic [7:0] pos_q;
  logic [1:0] mask_q;
  always @(posedge clk) begin
    pos_q  <= pos;
    mask_q <= rate_mask;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < 2; q++) begin
        int slot;
        slot = (pos_q + q) % 256;
        if (mask_q[q]) begin
          if (dfi_wrdata_en[q] !== expect_slot.exists(slot)) begin
            $error("phy_if: write data enable %0b on slot %0d, expected %0b", dfi_wrdata_en[q],
                   slot, expect_slot.exists(slot));
          end
          expect_slot.delete(slot);
        end
      end
    end
  end

  a_wr_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_late)
  else $error("phy_if: write data fetched too late for its slot");

  // Count read slots and MRRs at issue, and the beats and bytes they return
  longint rd_slots;
  longint rd_beats;
  longint mrr_issued;
  longint mrr_returned;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slots <= 0;
      rd_beats <= 0;
      mrr_issued <= 0;
      mrr_returned <= 0;
    end else begin
      automatic longint slots = 0;
      automatic longint mrrs = 0;
      for (int q = 0; q < 2; q++) begin
        logic [CHN_CD_W-1:0] cd;
        cd = iss_cd[q*CHN_CD_W+:CHN_CD_W];
        if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_RD) slots += cd[CHN_CD_BL16] ? 2 : 4;
        if (cd[CHN_CD_V] && cd[CHN_CD_CMD+:CHN_CMD_W] == CHN_CMD_MRR) mrrs += 1;
      end
      rd_slots <= rd_slots + slots;
      mrr_issued <= mrr_issued + mrrs;
      rd_beats <= rd_beats + beat_v[0] + beat_v[1];
      mrr_returned <= mrr_returned + mrr_valid;
    end
  end

  // MRR data never reaches the return buffer, and each MRR gives one byte
  a_mrr_not_to_port :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beats <= rd_slots)
  else $error("phy_if: more beats to the return buffer than read slots issued");

  a_beats_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_idle && beat_v == 2'b00 && !mrr_valid |-> rd_beats == rd_slots && mrr_returned == mrr_issued)
  else $error("phy_if: beats or MRR bytes do not match the reads and MRRs issued");

  // No data enable inside an open update window
  a_no_data_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_phyupd_ack || dfi_ctrlupd_req |-> dfi_wrdata_en == 2'b00 && dfi_rddata_en == 2'b00)
  else $error("phy_if: data enable inside an update window");

  // Update handshakes
  a_phyupd_ack :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_phyupd_ack |-> upd_hold)
  else $error("phy_if: PHY update acknowledged outside a window");

  a_ctrlupd_req :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_ctrlupd_req |-> upd_hold)
  else $error("phy_if: controller update requested outside a window");

  // No window opens while a refresh is urgent or a tick from it
  a_upd_near :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(upd_hold) |-> !$past(ref_near))
  else $error("phy_if: update window opened with a refresh near");

  // No window is granted while a refresh is near, also one that turned near during the drain
  a_upd_grant_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(dfi_phyupd_ack) || $rose(dfi_ctrlupd_req) |-> !$past(ref_near))
  else $error("phy_if: update window granted with a refresh near");

  // A window opens and stays open only with the device up and its exit time paid
  a_upd_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_phyupd_ack || dfi_ctrlupd_req |-> pwr_awake)
  else $error("phy_if: update window open with the device not awake");

  // No window is open while an MR4 read is in flight, from its MRR to the cycle its code applies
  a_upd_mr4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_phyupd_ack || dfi_ctrlupd_req |-> !mr4_flight)
  else $error("phy_if: update window open with an MR4 read in flight");

  // The maintenance hold of a switch ends 64 cycles after the swap at the latest
  localparam int HOLD_LIMIT = 64;
  int unsigned since_swap;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_swap <= 0;
    else if (sw_swap) since_swap <= 1;
    else if (since_swap != 0 && since_swap < HOLD_LIMIT) since_swap <= since_swap + 1;
  end

  a_maint_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sw_own_power && since_swap == HOLD_LIMIT) |-> !maint_hold)
  else $error("phy_if: maintenance still held %0d cycles after the swap", HOLD_LIMIT);

  a_ctrlupd_hold_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_ctrlupd_req && !dfi_ctrlupd_ack |=> dfi_ctrlupd_req)
  else $error("phy_if: controller update request dropped before the acknowledge");

endmodule

bind chn_phy_if chn_phy_if_chk #(
    .RRB_LINES(RRB_LINES)
) u_phy_if_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iss_cd(iss_cd),
    .upd_hold(upd_hold),
    .ref_near(ref_near),
    .mr4_flight(mr4_flight),
    .pwr_awake(pwr_awake),
    .sw_own_power(sw_own_power),
    .sw_swap(sw_swap),
    .maint_hold(maint_hold_q),
    .tm_wr_lat(tm_wr_lat),
    .pos(pos),
    .rate_mask(rate_mask),
    .dfi_wrdata_en(dfi_wrdata_en),
    .dfi_rddata_en(dfi_rddata_en),
    .dfi_rddata_valid(dfi_rddata_valid),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .rrb_alloc(rd_issue),
    .rrb_avail(rrb_avail),
    .rrb_overflow(rrb_overflow),
    .rd_error(rd_error),
    .wr_late(wr_late),
    .beat_fifo_count(u_rd.fifo_count),
    .beat_v(beat_v),
    .mrr_valid(mrr_valid),
    .rd_idle(rd_idle)
);
