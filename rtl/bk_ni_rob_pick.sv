// NI answer pick of one channel

module bk_ni_rob_pick #(
  parameter  int unsigned NI_SLOTS = 16,
  localparam int unsigned INDEX_W  = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [NI_SLOTS-1:0] cand_i,
  input  logic [NI_SLOTS-1:0] busy_i,
  input  logic                take_i,
  output logic [NI_SLOTS-1:0] pick_o,
  output logic                valid_o,
  output logic [ INDEX_W-1:0] slot_o
);

  localparam logic [NI_SLOTS-1:0] LOWEST = {{(NI_SLOTS - 1) {1'b0}}, 1'b1};

  logic [NI_SLOTS-1:0] cand_q;
  logic [NI_SLOTS-1:0] above_q;
  logic [NI_SLOTS-1:0] mask_q;
  logic [NI_SLOTS-1:0] open;
  logic [NI_SLOTS-1:0] upper;
  logic [NI_SLOTS-1:0] upper_first;
  logic [NI_SLOTS-1:0] open_first;
  logic                load;
  logic                valid_q;
  logic [ INDEX_W-1:0] slot_q;
  logic [ INDEX_W-1:0] pick_index;

  // Register the candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_i;
    end
  end

  // Mask the slot picked last cycle, whose candidate bit is one cycle stale,
  // and the slots in delivery
  assign open        = cand_q & ~mask_q & ~busy_i;

  // Give priority to the slots above the last pick
  assign upper       = open & above_q;
  assign upper_first = upper & ~(upper - LOWEST);
  assign open_first  = open & ~(open - LOWEST);

  assign load        = !valid_q || take_i;
  assign pick_o      = !load ? '0 : (|upper) ? upper_first : open_first;

  always_comb begin
    pick_index = '0;
    for (int s = 0; s < NI_SLOTS; s++) begin
      if (pick_o[s]) pick_index = INDEX_W'(s);
    end
  end

  // Hold the pick until the delivery stage takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      slot_q  <= '0;
      above_q <= '0;
      mask_q  <= '0;
    end else begin
      mask_q <= pick_o;
      if (load) begin
        valid_q <= |pick_o;
      end
      if (|pick_o) begin
        slot_q  <= pick_index;
        above_q <= ~(pick_o | (pick_o - LOWEST));
      end
    end
  end

  assign valid_o = valid_q;
  assign slot_o  = slot_q;

  // Assertions
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_o))
  else $error("bk_ni_rob_pick: more than one slot picked");

  a_pick_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_o & ~cand_q) == '0)
  else $error("bk_ni_rob_pick: picked a slot that is no candidate");

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_q)
  else $error("bk_ni_rob_pick: pick taken while none is held");

endmodule
