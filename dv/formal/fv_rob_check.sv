// Per-ID order and one answer per transaction of the reorder buffer

module fv_rob_check
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W   = 8,
  parameter  int unsigned ID_W     = 1,
  parameter  int unsigned NI_SLOTS = 4,
  localparam int unsigned INDEX_W  = $clog2(NI_SLOTS),
  localparam int unsigned TICKET_W = INDEX_W + 1,
  localparam int unsigned IDS      = 1 << ID_W
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                s_bvalid_o,
  input  logic                                s_bready_i,
  input  logic     [     ID_W-1:0]            s_bid_o,
  input  logic                                s_rvalid_o,
  input  logic                                s_rready_i,
  input  logic     [     ID_W-1:0]            s_rid_o,
  input  logic                                s_rlast_o,
  input  logic                                alloc_valid_i,
  input  logic     [   SLOT_W-1:0]            alloc_slot_i,
  input  ni_kind_e                            alloc_kind_i,
  input  logic     [     ID_W-1:0]            alloc_id_i,
  input  logic     [AXI_LEN_W-1:0]            alloc_len_i,
  input  logic     [ NI_SLOTS-1:0]            slot_busy_o,
  input  logic     [ NI_SLOTS-1:0]            slot_stop_o,
  input  logic     [ NI_SLOTS-1:0][CHUNK_W:0] slot_done_o,
  input  logic     [    CHUNK_W:0]            alloc_chunks_i,
  input  logic                                alloc_local_i,
  input  logic                                wdone_i,
  input  logic     [   SLOT_W-1:0]            wdone_slot_i,
  output logic     [ NI_SLOTS-1:0]            live_o,
  output logic     [AXI_LEN_W-1:0]            r_beat_o,
  output logic     [  INDEX_W-1:0]            r_slot_o,
  output logic                                r_burst_o,
  output logic     [  INDEX_W-1:0]            b_slot_o
);

  logic     [ NI_SLOTS-1:0]                live_q;
  ni_kind_e [ NI_SLOTS-1:0]                kind_q;
  logic     [ NI_SLOTS-1:0][     ID_W-1:0] id_q;
  logic     [ NI_SLOTS-1:0][AXI_LEN_W-1:0] len_q;
  logic     [ NI_SLOTS-1:0][ TICKET_W-1:0] ticket_q;
  logic     [ NI_SLOTS-1:0][    CHUNK_W:0] chunks_q;
  logic     [ NI_SLOTS-1:0]                local_q;
  logic     [ NI_SLOTS-1:0]                wdone_q;
  logic     [ NI_SLOTS-1:0]                complete;
  logic     [      IDS-1:0][ TICKET_W-1:0] next_read_q;
  logic     [      IDS-1:0][ TICKET_W-1:0] next_write_q;
  logic     [      IDS-1:0][ TICKET_W-1:0] answer_read_q;
  logic     [      IDS-1:0][ TICKET_W-1:0] answer_write_q;
  logic                                    r_burst_q;
  logic     [  INDEX_W-1:0]                r_slot_q;
  logic     [AXI_LEN_W-1:0]                r_beat_q;

  logic                                    b_take;
  logic                                    r_take;
  logic     [ NI_SLOTS-1:0]                b_head;
  logic     [ NI_SLOTS-1:0]                r_head;
  logic     [  INDEX_W-1:0]                b_slot;
  logic     [  INDEX_W-1:0]                r_first;
  logic     [  INDEX_W-1:0]                r_slot;
  logic     [  INDEX_W-1:0]                alloc_index;

  assign b_take      = s_bvalid_o && s_bready_i;
  assign r_take      = s_rvalid_o && s_rready_i;
  assign alloc_index = alloc_slot_i[INDEX_W-1:0];

  // Find the oldest unanswered transaction of the answer's ID and channel
  always_comb begin
    b_slot  = '0;
    r_first = '0;
    for (int s = 0; s < NI_SLOTS; s++) begin
      b_head[s] = live_q[s] && kind_q[s] == KIND_WRITE && id_q[s] == s_bid_o
               && ticket_q[s] == answer_write_q[s_bid_o];
      r_head[s] = live_q[s] && kind_q[s] == KIND_READ && id_q[s] == s_rid_o
               && ticket_q[s] == answer_read_q[s_rid_o];
      if (b_head[s]) b_slot = INDEX_W'(s);
      if (r_head[s]) r_first = INDEX_W'(s);
    end
  end

  // Take a slot as complete when every chunk completed, it timed out or it
  // was answered locally
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_complete
    assign complete[s] = local_q[s] || slot_stop_o[s] || slot_done_o[s] == chunks_q[s];
  end

  assign r_slot    = r_burst_q ? r_slot_q : r_first;
  assign live_o    = live_q;
  assign r_beat_o  = r_burst_q ? r_beat_q : '0;
  assign r_slot_o  = r_slot;
  assign r_burst_o = r_burst_q;
  assign b_slot_o  = b_slot;

  // Number the transactions of each ID and channel in acceptance order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      next_read_q    <= '0;
      next_write_q   <= '0;
      answer_read_q  <= '0;
      answer_write_q <= '0;
      r_burst_q      <= 1'b0;
      r_slot_q       <= '0;
      r_beat_q       <= '0;
    end else begin
      if (alloc_valid_i) begin
        live_q[alloc_index] <= 1'b1;
        if (alloc_kind_i == KIND_WRITE) begin
          next_write_q[alloc_id_i] <= next_write_q[alloc_id_i] + TICKET_W'(1);
        end else begin
          next_read_q[alloc_id_i] <= next_read_q[alloc_id_i] + TICKET_W'(1);
        end
      end
      if (b_take && b_head != '0) begin
        live_q[b_slot]          <= 1'b0;
        answer_write_q[s_bid_o] <= answer_write_q[s_bid_o] + TICKET_W'(1);
      end
      if (r_take) begin
        r_burst_q <= !s_rlast_o;
        r_slot_q  <= r_slot;
        r_beat_q  <= r_burst_q ? r_beat_q + AXI_LEN_W'(1) : AXI_LEN_W'(1);
        if (s_rlast_o) begin
          live_q[r_slot]         <= 1'b0;
          answer_read_q[s_rid_o] <= answer_read_q[s_rid_o] + TICKET_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q   <= '0;
      id_q     <= '0;
      len_q    <= '0;
      ticket_q <= '0;
      chunks_q <= '0;
      local_q  <= '0;
      wdone_q  <= '0;
    end else begin
      // Note the last W beat, which may come in the cycle of the allocation
      for (int s = 0; s < NI_SLOTS; s++) begin
        if (alloc_valid_i && alloc_index == INDEX_W'(s)) begin
          wdone_q[s] <= wdone_i && wdone_slot_i == SLOT_W'(s);
        end else if (wdone_i && wdone_slot_i == SLOT_W'(s)) begin
          wdone_q[s] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        chunks_q[alloc_index] <= alloc_chunks_i;
        local_q[alloc_index] <= alloc_local_i;
        kind_q[alloc_index] <= alloc_kind_i;
        id_q[alloc_index] <= alloc_id_i;
        len_q[alloc_index] <= alloc_len_i;
        ticket_q[alloc_index] <= alloc_kind_i == KIND_WRITE ? next_write_q[alloc_id_i]
                                                            : next_read_q[alloc_id_i];
      end
    end
  end

  // Allocate only a slot that holds no transaction
  a_rob_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_valid_i || !live_q[alloc_index]);

  // Free a slot exactly when its transaction is answered
  a_rob_slot_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_busy_o == live_q);

  // Answer a write only for an accepted, unanswered write of its ID, the
  // oldest one
  a_rob_b_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_take || b_head != '0);

  // Give a B only after the write's last W beat, and B or RLAST only once the
  // transaction completed, timed out or was answered locally
  a_rob_b_wdone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !b_take || b_head == '0 || wdone_q[b_slot]);

  a_rob_b_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !b_take || b_head == '0 || complete[b_slot]);

  a_rob_r_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(r_take && s_rlast_o) || (!r_burst_q && r_head == '0) || complete[r_slot]);

  // Start a read burst only for the oldest unanswered read of its ID, and
  // keep its beats together with RLAST on the last
  a_rob_r_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_take || r_burst_q || r_head != '0);

  a_rob_r_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(r_take && r_burst_q) || s_rid_o == id_q[r_slot_q]);

  a_rob_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !r_take || s_rlast_o == ((r_burst_q ? r_beat_q : '0) == len_q[r_slot]));

endmodule
