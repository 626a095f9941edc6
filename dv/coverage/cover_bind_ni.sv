// Cover points bound into the network interface

module bk_cover_ni_chan
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned NI_SLOTS   = 16,
  parameter int unsigned ID_W       = 6,
  parameter int unsigned PAGE_W     = 16,
  parameter int unsigned PAGE_SHIFT = 12,
  parameter ni_kind_e    KIND       = KIND_READ
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input logic                                      req_valid,
  input logic                                      req_blocked,
  input logic                                      req_mod,
  input logic     [      ID_W-1:0]                 req_id,
  input coord_t                                    req_dst,
  input logic     [    PAGE_W-1:0]                 req_page,
  input logic     [PAGE_SHIFT-1:0]                 req_first,
  input logic     [PAGE_SHIFT-1:0]                 req_last,
  input logic     [  NI_SLOTS-1:0]                 slot_busy,
  input ni_kind_e [  NI_SLOTS-1:0]                 slot_kind,
  input logic     [  NI_SLOTS-1:0][      ID_W-1:0] slot_id,
  input coord_t   [  NI_SLOTS-1:0]                 slot_dst,
  input logic     [  NI_SLOTS-1:0]                 slot_mesh,
  input logic     [  NI_SLOTS-1:0]                 slot_mod,
  input logic     [  NI_SLOTS-1:0][    PAGE_W-1:0] slot_page,
  input logic     [  NI_SLOTS-1:0][PAGE_SHIFT-1:0] slot_first,
  input logic     [  NI_SLOTS-1:0][PAGE_SHIFT-1:0] slot_last
);

  logic overlap_wait;
  logic strict_wait;

  // Sort a waiting request by the older transactions that hold it
  always_comb begin
    overlap_wait = 1'b0;
    strict_wait  = 1'b0;
    for (int unsigned slot = 0; slot < NI_SLOTS; slot++) begin
      if (slot_busy[slot] && slot_kind[slot] == KIND && slot_mesh[slot]
          && slot_id[slot] == req_id && slot_dst[slot] == req_dst) begin
        if (req_mod && slot_mod[slot] && slot_page[slot] == req_page
            && slot_first[slot] <= req_last && req_first <= slot_last[slot]) begin
          overlap_wait = 1'b1;
        end
        if (!req_mod || !slot_mod[slot]) strict_wait = 1'b1;
      end
    end
  end

  // Same ID and destination, overlapping ranges
  c_order_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid && req_blocked && overlap_wait);

  // Same ID and destination, one of the two non-modifiable
  c_order_non_modifiable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid && req_blocked && strict_wait);

endmodule

module bk_cover_ni_chunk_wait #(
  parameter bit WRITE = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic waiting
);

  // Non-modifiable INCR chunk waiting for the previous chunk
  if (WRITE) begin : g_write
    c_chunk_wait_write :
    cover property (@(posedge clk_i) disable iff (!rst_ni) waiting);
  end else begin : g_read
    c_chunk_wait_read :
    cover property (@(posedge clk_i) disable iff (!rst_ni) waiting);
  end

endmodule

module bk_cover_ni_rob
  import bk_axi_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  r_take,
  input logic [AXI_RESP_W-1:0] r_resp,
  input logic                  b_take,
  input logic [AXI_RESP_W-1:0] b_resp,
  input logic                  b_locked,
  input logic                  timeout,
  input logic                  late_drop
);

  // Exclusive answers to the master
  c_exokay_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take && r_resp == RESP_EXOKAY);
  c_exokay_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take && b_resp == RESP_EXOKAY);
  c_exclusive_write_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take && b_locked && b_resp == RESP_OKAY);

  // Initiator timeout and a late completion dropped
  c_init_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout);
  c_late_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_drop);

endmodule

module bk_cover_ni_generations
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned NI_SLOTS = 16,
  localparam int unsigned COUNT_W  = CHUNK_W + 1
) (
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input logic   [    NI_SLOTS-1:0][1:0][COUNT_W-1:0] owed,
  input coord_t [    NI_SLOTS-1:0][1:0]              owed_dst,
  input logic   [DEAD_ENTRIES-1:0]                   pending,
  input coord_t [DEAD_ENTRIES-1:0]                   pending_tile,
  input logic                                        apply
);

  logic both_owe;
  logic forgets;

  // Find a slot that owes in both generations, and owed counts a release drops
  always_comb begin
    both_owe = 1'b0;
    forgets  = 1'b0;
    for (int unsigned slot = 0; slot < NI_SLOTS; slot++) begin
      if (owed[slot][0] != '0 && owed[slot][1] != '0) both_owe = 1'b1;
      for (int unsigned gen = 0; gen < 2; gen++) begin
        for (int unsigned entry = 0; entry < DEAD_ENTRIES; entry++) begin
          if (owed[slot][gen] != '0 && pending[entry] && pending_tile[entry] == owed_dst[slot][gen])
            forgets = 1'b1;
        end
      end
    end
  end

  // Both generations of one slot owing completions
  c_both_generations_owe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_owe);

  // Release that forgets owed completions
  c_release_forgets :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply && forgets);

endmodule

module bk_cover_ni_regs (
  input logic clk_i,
  input logic rst_ni,
  input logic dead_cleared
);

  // Software clears a listed destination
  c_dead_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dead_cleared);

endmodule

module bk_cover_ni_tgt
  import bk_axi_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         ar_take,
  input logic       [AXI_BURST_W-1:0] ar_burst,
  input logic                         aw_take,
  input logic       [AXI_BURST_W-1:0] aw_burst,
  input logic                         isolate,
  input iso_cause_e                   isolate_cause,
  input logic                         timeout,
  input logic                         late_drop
);

  // Burst types issued to the slave
  c_tgt_fixed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_take && ar_burst == BURST_FIXED) || (aw_take && aw_burst == BURST_FIXED));
  c_tgt_incr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_take && ar_burst == BURST_INCR) || (aw_take && aw_burst == BURST_INCR));
  c_tgt_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_take && ar_burst == BURST_WRAP) || (aw_take && aw_burst == BURST_WRAP));

  // Target timeout and a late slave answer dropped
  c_tgt_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout);
  c_tgt_late_answer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_drop);

  // Isolation by each trigger
  c_isolate_awready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) isolate && isolate_cause == ISO_AWREADY);
  c_isolate_wready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) isolate && isolate_cause == ISO_WREADY);
  c_isolate_arready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) isolate && isolate_cause == ISO_ARREADY);
  c_isolate_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) isolate && isolate_cause == ISO_FULL);

endmodule

module bk_cover_retire_seq #(
  parameter int unsigned TILES = 96
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             drained,
  input logic [TILES-1:0] retire_ack
);

  logic [TILES-1:0] ack_q;

  // Keep last cycle's acknowledges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ack_q <= '0;
    else ack_q <= retire_ack;
  end

  // Interfaces drained, and retire_ack_o raised
  c_retire_drained :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drained);
  c_retire_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (retire_ack & ~ack_q) != '0);

endmodule

bind bk_ni_req_chan bk_cover_ni_chan #(
  .NI_SLOTS  (NI_SLOTS),
  .ID_W      (ID_W),
  .PAGE_W    (PAGE_W),
  .PAGE_SHIFT(PAGE_SHIFT),
  .KIND      (KIND)
) u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_valid  (req_valid_o),
  .req_blocked(req_blocked_o),
  .req_mod    (req_mod_o),
  .req_id     (req_id_o),
  .req_dst    (req_dst_o),
  .req_page   (req_page_o),
  .req_first  (req_first_o),
  .req_last   (req_last_o),
  .slot_busy  (slot_busy_i),
  .slot_kind  (slot_kind_i),
  .slot_id    (slot_id_i),
  .slot_dst   (slot_dst_i),
  .slot_mesh  (slot_mesh_i),
  .slot_mod   (slot_mod_i),
  .slot_page  (slot_page_i),
  .slot_first (slot_first_i),
  .slot_last  (slot_last_i)
);

bind bk_ni_req_rd bk_cover_ni_chunk_wait #(
  .WRITE(1'b0)
) u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .waiting(cur_valid_q && have && !stopped && !rule3_ok)
);

bind bk_ni_req_wr bk_cover_ni_chunk_wait #(
  .WRITE(1'b1)
) u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .waiting(send_ready && !send_stopped && !rule3_ok)
);

bind bk_ni_rob bk_cover_ni_rob u_cover (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .r_take   (s_rvalid_o && s_rready_i),
  .r_resp   (s_rresp_o),
  .b_take   (s_bvalid_o && s_bready_i),
  .b_resp   (s_bresp_o),
  .b_locked (lock_q[b_slot]),
  .timeout  (timeout_o),
  .late_drop(late_drop_o)
);

bind bk_ni_rob_timeout bk_cover_ni_generations #(
  .NI_SLOTS(NI_SLOTS)
) u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .owed        (owed_q),
  .owed_dst    (owed_dst_q),
  .pending     (pending_q),
  .pending_tile(pending_tile_q),
  .apply       (apply)
);

bind bk_ni_regs bk_cover_ni_regs u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .dead_cleared((dead_clear & dead_valid_q) != '0)
);

bind bk_ni_tgt bk_cover_ni_tgt u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ar_take      (m_arvalid_o && m_arready_i),
  .ar_burst     (m_arburst_o),
  .aw_take      (m_awvalid_o && m_awready_i),
  .aw_burst     (m_awburst_o),
  .isolate      (isolate_o),
  .isolate_cause(isolate_cause_o),
  .timeout      (timeout_o),
  .late_drop    (late_drop_o)
);

bind bk_retire_seq bk_cover_retire_seq #(
  .TILES(TILES)
) u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .drained   (state_q == SEQ_DRAIN && state_d == SEQ_RSP_MESH),
  .retire_ack(retire_ack_o)
);
