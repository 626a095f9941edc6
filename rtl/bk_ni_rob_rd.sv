// NI read data delivery

module bk_ni_rob_rd
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W     = 256,
  parameter  int unsigned ID_W       = 6,
  parameter  int unsigned NI_SLOTS   = 16,
  parameter  int unsigned ROB_BLOCKS = 16,
  localparam int unsigned INDEX_W    = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1,
  localparam int unsigned BLOCK_W    = (ROB_BLOCKS > 1) ? $clog2(ROB_BLOCKS) : 1,
  localparam int unsigned RAM_W      = DATA_W + AXI_RESP_W,
  localparam int unsigned RAM_ADDR_W = BLOCK_W + BEAT_W,
  localparam int unsigned COUNT_W    = CHUNK_W + 1
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // Picked read
  input  logic                                      pick_valid_i,
  input  logic      [   INDEX_W-1:0]                pick_slot_i,
  output logic                                      pick_take_o,
  // Slot fields
  input  logic      [  NI_SLOTS-1:0][     ID_W-1:0] slot_id_i,
  input  logic      [  NI_SLOTS-1:0][AXI_LEN_W-1:0] slot_len_i,
  input  logic      [  NI_SLOTS-1:0]                slot_local_i,
  input  axi_resp_e [  NI_SLOTS-1:0]                slot_local_resp_i,
  input  logic      [  NI_SLOTS-1:0]                slot_timed_out_i,
  // Block records
  input  logic      [ROB_BLOCKS-1:0]                blk_valid_i,
  input  logic      [ROB_BLOCKS-1:0][  INDEX_W-1:0] blk_slot_i,
  input  logic      [ROB_BLOCKS-1:0][  CHUNK_W-1:0] blk_chunk_i,
  input  logic      [ROB_BLOCKS-1:0][  COUNT_W-1:0] blk_arrived_i,
  input  logic      [ROB_BLOCKS-1:0]                blk_refused_i,
  // Reorder RAM write port
  input  logic                                      ram_we_i,
  input  logic      [RAM_ADDR_W-1:0]                ram_waddr_i,
  input  logic      [     RAM_W-1:0]                ram_wdata_i,
  // AXI4 R channel
  output logic                                      s_rvalid_o,
  input  logic                                      s_rready_i,
  output logic      [      ID_W-1:0]                s_rid_o,
  output logic      [    DATA_W-1:0]                s_rdata_o,
  output logic      [AXI_RESP_W-1:0]                s_rresp_o,
  output logic                                      s_rlast_o,
  // Slot in delivery, freed block and finished burst
  output logic      [  NI_SLOTS-1:0]                busy_o,
  output logic                                      blk_free_o,
  output logic      [   BLOCK_W-1:0]                blk_free_index_o,
  output logic                                      done_o,
  output logic      [   INDEX_W-1:0]                done_slot_o
);

  localparam logic [NI_SLOTS-1:0] LOWEST = {{(NI_SLOTS - 1) {1'b0}}, 1'b1};

  // Burst being read out of the RAM
  logic                       run_valid_q;
  logic      [   INDEX_W-1:0] run_slot_q;
  logic      [ AXI_LEN_W-1:0] run_index_q;

  // Beat offered on R
  logic                       out_valid_q;
  logic      [      ID_W-1:0] out_id_q;
  logic                       out_last_q;
  logic                       out_zero_q;
  axi_resp_e                  out_code_q;
  logic      [   INDEX_W-1:0] out_slot_q;
  logic                       out_free_q;
  logic      [   BLOCK_W-1:0] out_block_q;

  logic                       cur_valid;
  logic      [   INDEX_W-1:0] cur_slot;
  logic      [ AXI_LEN_W-1:0] cur_index;
  logic      [   CHUNK_W-1:0] cur_chunk;
  logic      [    BEAT_W-1:0] cur_beat;
  logic      [ROB_BLOCKS-1:0] match;
  logic      [ROB_BLOCKS-1:0] match_ready;
  logic      [ROB_BLOCKS-1:0] match_refused;
  logic      [   BLOCK_W-1:0] match_index;
  logic                       has_block;
  logic                       data_ready;
  logic                       refused;
  logic                       is_local;
  logic                       timed_out;
  logic                       avail;
  logic                       zero;
  axi_resp_e                  code;
  logic                       last;
  logic                       chunk_end;
  logic                       out_ready;
  logic                       issue;
  logic                       handshake;
  logic      [     RAM_W-1:0] ram_rdata;

  // Select the beat to read next
  assign cur_valid = run_valid_q || pick_valid_i;
  assign cur_slot  = run_valid_q ? run_slot_q : pick_slot_i;
  assign cur_index = run_valid_q ? run_index_q : '0;
  assign cur_chunk = cur_index[BEAT_W+:CHUNK_W];
  assign cur_beat  = cur_index[BEAT_W-1:0];

  // Find the chunk's block
  for (genvar b = 0; b < ROB_BLOCKS; b++) begin : g_match
    assign match[b] = blk_valid_i[b] && blk_slot_i[b] == cur_slot && blk_chunk_i[b] == cur_chunk;
    assign match_ready[b] = match[b] && blk_arrived_i[b] > COUNT_W'(cur_beat);
    assign match_refused[b] = match[b] && blk_refused_i[b];
  end

  always_comb begin
    match_index = '0;
    for (int b = 0; b < ROB_BLOCKS; b++) begin
      if (match[b]) match_index = BLOCK_W'(b);
    end
  end

  assign has_block  = |match;
  assign data_ready = |match_ready;
  assign refused    = |match_refused;
  assign is_local   = slot_local_i[cur_slot];
  assign timed_out  = slot_timed_out_i[cur_slot];

  // Data from the RAM, or a zero beat with the code of a local answer, a
  // refused chunk or a timed-out chunk
  always_comb begin
    zero  = 1'b1;
    code  = RESP_OKAY;
    avail = 1'b1;
    if (is_local) begin
      code = slot_local_resp_i[cur_slot];
    end else if (refused) begin
      code = RESP_DECERR;
    end else if (data_ready) begin
      zero = 1'b0;
    end else if (timed_out) begin
      code = RESP_SLVERR;
    end else begin
      avail = 1'b0;
    end
  end

  assign last        = cur_index == slot_len_i[cur_slot];
  assign chunk_end   = last || cur_beat == BEAT_W'(CHUNK_BEATS - 1);
  assign out_ready   = !out_valid_q || s_rready_i;
  assign issue       = cur_valid && avail && out_ready;
  assign handshake   = out_valid_q && s_rready_i;
  assign pick_take_o = issue && !run_valid_q;

  // Step through the burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_slot_q  <= '0;
      run_index_q <= '0;
    end else if (issue) begin
      run_valid_q <= !last;
      run_slot_q  <= cur_slot;
      run_index_q <= cur_index + AXI_LEN_W'(1);
    end
  end

  // Load the output beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_id_q    <= '0;
      out_last_q  <= 1'b0;
      out_zero_q  <= 1'b0;
      out_code_q  <= RESP_OKAY;
      out_slot_q  <= '0;
      out_free_q  <= 1'b0;
      out_block_q <= '0;
    end else if (issue) begin
      out_valid_q <= 1'b1;
      out_id_q    <= slot_id_i[cur_slot];
      out_last_q  <= last;
      out_zero_q  <= zero;
      out_code_q  <= code;
      out_slot_q  <= cur_slot;
      out_free_q  <= has_block && chunk_end;
      out_block_q <= match_index;
    end else if (handshake) begin
      out_valid_q <= 1'b0;
    end
  end

  // Reorder RAM, read one beat ahead of R
  bk_ram #(
    .WIDTH(RAM_W),
    .DEPTH(ROB_BLOCKS * CHUNK_BEATS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_we_i),
    .waddr_i(ram_waddr_i),
    .wdata_i(ram_wdata_i),
    .re_i   (issue && !zero),
    .raddr_i({match_index, cur_beat}),
    .rdata_o(ram_rdata)
  );

  assign s_rvalid_o       = out_valid_q;
  assign s_rid_o          = out_id_q;
  assign s_rlast_o        = out_last_q;
  assign s_rdata_o        = out_zero_q ? '0 : ram_rdata[DATA_W-1:0];
  assign s_rresp_o        = out_zero_q ? out_code_q : ram_rdata[DATA_W+:AXI_RESP_W];

  assign busy_o           = run_valid_q ? (LOWEST << run_slot_q) : '0;
  assign blk_free_o       = handshake && out_free_q;
  assign blk_free_index_o = out_block_q;
  assign done_o           = handshake && out_last_q;
  assign done_slot_o      = out_slot_q;

  // Assertions
  logic                  past_valid_q;
  logic [      ID_W-1:0] past_id_q;
  logic                  past_last_q;
  logic [    DATA_W-1:0] past_data_q;
  logic [AXI_RESP_W-1:0] past_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      past_id_q    <= '0;
      past_last_q  <= 1'b0;
      past_data_q  <= '0;
      past_resp_q  <= '0;
    end else begin
      past_valid_q <= s_rvalid_o && !s_rready_i;
      past_id_q    <= s_rid_o;
      past_last_q  <= s_rlast_o;
      past_data_q  <= s_rdata_o;
      past_resp_q  <= s_rresp_o;
    end
  end

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> s_rvalid_o && s_rid_o == past_id_q && s_rlast_o == past_last_q
                  && s_rdata_o == past_data_q && s_rresp_o == past_resp_q)
  else $error("bk_ni_rob_rd: R beat withdrawn or changed before it was taken");

  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match))
  else $error("bk_ni_rob_rd: two blocks hold one chunk");

  a_local_no_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid && is_local |-> !has_block)
  else $error("bk_ni_rob_rd: locally answered read holds a block");

  a_run_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_valid_q && pick_valid_i |-> run_slot_q != pick_slot_i)
  else $error("bk_ni_rob_rd: slot in delivery picked again");

endmodule
