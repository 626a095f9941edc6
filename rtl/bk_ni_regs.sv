// NI register window

module bk_ni_regs
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned DATA_W          = 256,
  parameter int unsigned FLIT_W          = 288,
  parameter int unsigned ID_W            = 6,
  parameter int unsigned NI_SLOTS        = 16,
  parameter int unsigned ROB_BLOCKS      = 16,
  parameter int unsigned TGT_SLOTS       = 16,
  parameter int unsigned W_BLOCKS        = 2,
  parameter int unsigned TGT_READ_BLOCKS = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic       [ NI_OFFSET_W-1:0] paddr_i,
  input  logic       [  APB_DATA_W-1:0] pwdata_i,
  input  logic       [APB_DATA_W/8-1:0] pstrb_i,
  output logic       [  APB_DATA_W-1:0] prdata_o,
  output logic                          pready_o,
  output logic                          pslverr_o,
  // Timeout settings and the shared prescaler tick
  output logic                          tick_o,
  output logic       [            15:0] init_timeout_o,
  output logic       [            15:0] tgt_timeout_o,
  // Dead-destination list
  input  logic                          dead_insert_i,
  input  coord_t                        dead_tile_i,
  output logic       [DEAD_ENTRIES-1:0] dead_valid_o,
  output coord_t     [DEAD_ENTRIES-1:0] dead_tile_o,
  output logic                          release_o,
  output coord_t                        release_tile_o,
  input  logic                          release_pending_i,
  input  logic       [DEAD_ENTRIES-1:0] release_waiting_i,
  input  coord_t     [DEAD_ENTRIES-1:0] release_waiting_tile_i,
  // Isolation of the target side
  input  logic                          isolate_i,
  input  iso_cause_e                    isolate_cause_i,
  output logic                          isolated_o,
  // Counted events, idle state and the interrupt
  input  ni_events_t                    events_i,
  input  ni_idle_t                      idle_i,
  output logic                          irq_o
);

  localparam int unsigned SETTING_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned DEAD_OVERFLOW_BIT = DEAD_ENTRIES;

  // Counter indices, in offset order from REQUESTS
  localparam int unsigned CNT_REQUESTS = 0;
  localparam int unsigned CNT_RESPONSES = 1;
  localparam int unsigned CNT_REFUSALS = 2;
  localparam int unsigned CNT_INIT_TIMEOUTS = 3;
  localparam int unsigned CNT_TGT_TIMEOUTS = 4;
  localparam int unsigned CNT_LATE_DROPS = 5;
  localparam int unsigned CNT_ISOLATED_REQS = 6;
  localparam int unsigned CNT_RELEASE_REFUSALS = 7;

  if (NI_SLOTS > 63 || ROB_BLOCKS > 63 || TGT_SLOTS > 63 || W_BLOCKS > 15 || TGT_READ_BLOCKS > 31
      || ID_W > 15) begin : g_bad_build
    $error("bk_ni_regs: a parameter does not fit its BUILD field");
  end

  // Registers
  logic       [   SETTING_W-1:0]                init_timeout_q;
  logic       [   SETTING_W-1:0]                tgt_timeout_q;
  logic       [   SETTING_W-1:0]                prescale_q;
  logic       [   SETTING_W-1:0]                prescale_count_q;
  logic                                         tick_q;
  logic       [DEAD_ENTRIES-1:0]                dead_valid_q;
  coord_t     [DEAD_ENTRIES-1:0]                dead_tile_q;
  logic                                         dead_overflow_q;
  logic                                         release_q;
  coord_t                                       release_tile_q;
  logic                                         isolated_q;
  iso_cause_e                                   isolate_cause_q;
  logic       [    IRQ_BITS-1:0]                irq_status_q;
  logic       [    IRQ_BITS-1:0]                irq_enable_q;
  logic                                         irq_q;
  logic       [    COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  // APB access
  logic                                         access;
  logic                                         pready_q;
  logic                                         pready_d;
  logic                                         pslverr_q;
  logic       [  APB_DATA_W-1:0]                prdata_q;
  logic                                         write;
  logic                                         known;
  logic       [  APB_DATA_W-1:0]                read_value;
  logic       [  APB_DATA_W-1:0]                build;
  logic       [  APB_DATA_W-1:0]                dead_word;

  // Release decision
  coord_t                                       write_tile;
  logic       [DEAD_ENTRIES-1:0]                release_joins;
  logic                                         release_refuse;
  logic                                         release_write;
  logic                                         release_refused;

  // Dead-list updates
  logic       [DEAD_ENTRIES-1:0]                dead_clear;
  logic       [DEAD_ENTRIES-1:0]                dead_kept;
  logic       [DEAD_ENTRIES-1:0]                dead_listed;
  logic       [DEAD_ENTRIES-1:0]                dead_empty;
  logic       [DEAD_ENTRIES-1:0]                dead_first;
  logic                                         dead_overflow;

  // Event sources of the counters and the interrupt status
  logic       [    COUNTERS-1:0]                count_event;
  logic       [    IRQ_BITS-1:0]                irq_event;
  logic       [    COUNTERS-1:0]                counter_write;

  // Complete an access in its second access cycle
  assign access   = psel_i && penable_i;
  assign pready_d = access && !pready_q;
  assign write    = access && pready_q && pwrite_i;

  // Build parameters
  always_comb begin
    build        = '0;
    build[5:0]   = 6'(NI_SLOTS);
    build[11:6]  = 6'(ROB_BLOCKS);
    build[17:12] = 6'(TGT_SLOTS);
    build[21:18] = 4'(W_BLOCKS);
    build[26:22] = 5'(TGT_READ_BLOCKS);
    build[30:27] = 4'(ID_W);
  end

  always_comb begin
    dead_word = '0;
    for (int i = 0; i < DEAD_ENTRIES; i++) begin
      dead_word[8*i+:8] = dead_tile_q[i];
    end
  end

  // Decode the offset
  always_comb begin
    known      = 1'b1;
    read_value = '0;
    case (paddr_i)
      NI_REG_BUILD: read_value = build;
      NI_REG_INIT_TIMEOUT: read_value = APB_DATA_W'(init_timeout_q);
      NI_REG_TGT_TIMEOUT: read_value = APB_DATA_W'(tgt_timeout_q);
      NI_REG_PRESCALE: read_value = APB_DATA_W'(prescale_q);
      NI_REG_DEAD: read_value = dead_word;
      NI_REG_DEAD_CLEAR: read_value = APB_DATA_W'({dead_overflow_q, dead_valid_q});
      NI_REG_RELEASE: read_value = '0;
      NI_REG_ISOLATION: read_value = APB_DATA_W'({isolate_cause_q, isolated_q});
      NI_REG_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_q);
      NI_REG_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_q);
      NI_REG_STATE:
      read_value = APB_DATA_W'({
        idle_i.drained, release_pending_i, idle_i.tgt_idle, idle_i.init_idle
      });
      NI_REG_REQUESTS: read_value = counter_q[CNT_REQUESTS];
      NI_REG_RESPONSES: read_value = counter_q[CNT_RESPONSES];
      NI_REG_REFUSALS: read_value = counter_q[CNT_REFUSALS];
      NI_REG_INIT_TIMEOUTS: read_value = counter_q[CNT_INIT_TIMEOUTS];
      NI_REG_TGT_TIMEOUTS: read_value = counter_q[CNT_TGT_TIMEOUTS];
      NI_REG_LATE_DROPS: read_value = counter_q[CNT_LATE_DROPS];
      NI_REG_ISOLATED_REQS: read_value = counter_q[CNT_ISOLATED_REQS];
      NI_REG_RELEASE_REFUSALS: read_value = counter_q[CNT_RELEASE_REFUSALS];
      default: known = 1'b0;
    endcase
  end

  // Refuse a release of a new destination while every queue entry waits. The
  // decision is taken in the first access cycle from the queue's registers,
  // which already hold the release of the previous access.
  assign write_tile = coord_t'(pwdata_i[2*COORD_W-1:0]);

  for (genvar i = 0; i < DEAD_ENTRIES; i++) begin : g_release_joins
    assign release_joins[i] = release_waiting_i[i] && release_waiting_tile_i[i] == write_tile;
  end

  assign release_refuse = pwrite_i && paddr_i == NI_REG_RELEASE && release_waiting_i == '1
                       && release_joins == '0;

  // Answer from registers, one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pready_d && (!known || release_refuse);
      prdata_q  <= (pready_d && !pwrite_i && known) ? read_value : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // Write the settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_timeout_q <= '0;
      tgt_timeout_q  <= '0;
      prescale_q     <= '0;
      irq_enable_q   <= '0;
    end else if (write) begin
      case (paddr_i)
        NI_REG_INIT_TIMEOUT: init_timeout_q <= pwdata_i[SETTING_W-1:0];
        NI_REG_TGT_TIMEOUT:  tgt_timeout_q <= pwdata_i[SETTING_W-1:0];
        NI_REG_PRESCALE:     prescale_q <= pwdata_i[SETTING_W-1:0];
        NI_REG_IRQ_ENABLE:   irq_enable_q <= pwdata_i[IRQ_BITS-1:0];
        default:             ;
      endcase
    end
  end

  assign init_timeout_o = init_timeout_q;
  assign tgt_timeout_o  = tgt_timeout_q;

  // Tick once every PRESCALE + 1 cycles. A PRESCALE written below the count
  // ends the period at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
      tick_q           <= 1'b0;
    end else if (prescale_count_q >= prescale_q) begin
      prescale_count_q <= '0;
      tick_q           <= 1'b1;
    end else begin
      prescale_count_q <= prescale_count_q + SETTING_W'(1);
      tick_q           <= 1'b0;
    end
  end

  assign tick_o     = tick_q;

  // Clear dead entries, then enter a new destination unless it is listed
  assign dead_clear = (write && paddr_i == NI_REG_DEAD_CLEAR) ? pwdata_i[DEAD_ENTRIES-1:0] : '0;
  assign dead_kept  = dead_valid_q & ~dead_clear;

  for (genvar i = 0; i < DEAD_ENTRIES; i++) begin : g_dead_listed
    assign dead_listed[i] = dead_kept[i] && dead_tile_q[i] == dead_tile_i;
  end

  assign dead_empty    = ~dead_kept;
  assign dead_first    = dead_empty & ~(dead_empty - DEAD_ENTRIES'(1));
  assign dead_overflow = dead_insert_i && dead_listed == '0 && dead_empty == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_valid_q    <= '0;
      dead_tile_q     <= '0;
      dead_overflow_q <= 1'b0;
    end else begin
      for (int i = 0; i < DEAD_ENTRIES; i++) begin
        if (dead_insert_i && dead_listed == '0 && dead_first[i]) begin
          dead_valid_q[i] <= 1'b1;
          dead_tile_q[i]  <= dead_tile_i;
        end else if (dead_clear[i]) begin
          dead_valid_q[i] <= 1'b0;
          dead_tile_q[i]  <= '0;
        end
      end
      if (dead_overflow) begin
        dead_overflow_q <= 1'b1;
      end else if (write && paddr_i == NI_REG_DEAD_CLEAR && pwdata_i[DEAD_OVERFLOW_BIT]) begin
        dead_overflow_q <= 1'b0;
      end
    end
  end

  assign dead_valid_o    = dead_valid_q;
  assign dead_tile_o     = dead_tile_q;

  // Pulse an accepted release with its destination
  assign release_write   = write && paddr_i == NI_REG_RELEASE;
  assign release_refused = release_write && pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q      <= 1'b0;
      release_tile_q <= '0;
    end else begin
      release_q <= release_write && !pslverr_q;
      if (release_write && !pslverr_q) begin
        release_tile_q <= write_tile;
      end
    end
  end

  assign release_o      = release_q;
  assign release_tile_o = release_tile_q;

  // Enter isolation with its first cause, and leave it by a write. A trigger
  // in the cycle of that write keeps the target isolated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolated_q      <= 1'b0;
      isolate_cause_q <= ISO_NONE;
    end else if (isolate_i) begin
      isolated_q <= 1'b1;
      if (!isolated_q) isolate_cause_q <= isolate_cause_i;
    end else if (write && paddr_i == NI_REG_ISOLATION && pwdata_i[0]) begin
      isolated_q      <= 1'b0;
      isolate_cause_q <= ISO_NONE;
    end
  end

  assign isolated_o                        = isolated_q;

  // Count events. A write clears a counter, and an event in the same cycle
  // counts after the clear.
  assign count_event[CNT_REQUESTS]         = events_i.request;
  assign count_event[CNT_RESPONSES]        = events_i.response;
  assign count_event[CNT_REFUSALS]         = events_i.refusal;
  assign count_event[CNT_INIT_TIMEOUTS]    = events_i.init_timeout;
  assign count_event[CNT_TGT_TIMEOUTS]     = events_i.tgt_timeout;
  assign count_event[CNT_LATE_DROPS]       = events_i.late_drop;
  assign count_event[CNT_ISOLATED_REQS]    = events_i.isolated_request;
  assign count_event[CNT_RELEASE_REFUSALS] = release_refused;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    assign counter_write[c] = write && paddr_i == NI_REG_REQUESTS + NI_OFFSET_W'(4 * c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else if (counter_write[c]) begin
        counter_q[c] <= COUNTER_W'(count_event[c]);
      end else if (count_event[c]) begin
        counter_q[c] <= counter_q[c] + 1'b1;
      end
    end
  end

  // Set status bits on events and clear them by writing ones. An event in the
  // cycle of the clear stays set.
  assign irq_event[IRQ_INIT_TIMEOUT]  = events_i.init_timeout;
  assign irq_event[IRQ_TGT_TIMEOUT]   = events_i.tgt_timeout;
  assign irq_event[IRQ_ISOLATION]     = isolate_i;
  assign irq_event[IRQ_DEAD_OVERFLOW] = dead_overflow || events_i.dead_overflow;
  assign irq_event[IRQ_LATE_DROP]     = events_i.late_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write && paddr_i == NI_REG_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~pwdata_i[IRQ_BITS-1:0]) | irq_event;
      end else begin
        irq_status_q <= irq_status_q | irq_event;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Ignored inputs
  logic unused;
  assign unused = ^{DATA_W, FLIT_W, pstrb_i};

  // Assertions on the APB handshake
  logic                   past_setup_q;
  logic                   past_wait_q;
  logic [NI_OFFSET_W-1:0] past_paddr_q;
  logic                   past_pwrite_q;
  logic [ APB_DATA_W-1:0] past_pwdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_setup_q  <= 1'b0;
      past_wait_q   <= 1'b0;
      past_paddr_q  <= '0;
      past_pwrite_q <= 1'b0;
      past_pwdata_q <= '0;
    end else begin
      past_setup_q  <= psel_i && !penable_i;
      past_wait_q   <= access && !pready_o;
      past_paddr_q  <= paddr_i;
      past_pwrite_q <= pwrite_i;
      past_pwdata_q <= pwdata_i;
    end
  end

  // Keep last cycle's release entries for the refusal check
  logic   [DEAD_ENTRIES-1:0] past_waiting_q;
  coord_t [DEAD_ENTRIES-1:0] past_waiting_tile_q;
  logic   [DEAD_ENTRIES-1:0] past_joins;
  logic   [DEAD_ENTRIES-1:0] release_listed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_waiting_q      <= '0;
      past_waiting_tile_q <= '0;
    end else begin
      past_waiting_q      <= release_waiting_i;
      past_waiting_tile_q <= release_waiting_tile_i;
    end
  end

  for (genvar i = 0; i < DEAD_ENTRIES; i++) begin : g_past_joins
    assign past_joins[i]     = past_waiting_q[i] && past_waiting_tile_q[i] == write_tile;
    assign release_listed[i] = release_waiting_i[i] && release_waiting_tile_i[i] == release_tile_q;
  end

  a_enable_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("bk_ni_regs: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_setup_q |-> access)
  else $error("bk_ni_regs: setup phase not followed by an access phase");

  a_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_setup_q || past_wait_q |-> psel_i && paddr_i == past_paddr_q && pwrite_i == past_pwrite_q
                                 && (!pwrite_i || pwdata_i == past_pwdata_q))
  else $error("bk_ni_regs: address, direction or write data changed during an access");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> access)
  else $error("bk_ni_regs: PREADY outside an access phase");

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_wait_q |-> pready_o)
  else $error("bk_ni_regs: access not completed after one wait state");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("bk_ni_regs: PSLVERR without PREADY");

  // A release write ends in an error exactly when, as its wait state began,
  // four other releases waited, and only an accepted one reaches the queue
  a_release_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pready_o && pwrite_i && paddr_i == NI_REG_RELEASE |->
      pslverr_o == (past_waiting_q == '1 && past_joins == '0))
  else $error("bk_ni_regs: release of tile %0h answered pslverr %b", write_tile, pslverr_o);

  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_o |-> release_waiting_i != '1 || release_listed != '0)
  else $error("bk_ni_regs: release of tile %0h passed to a full queue", release_tile_o);

  c_release_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_refused);

  c_release_joined :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    release_write && !pslverr_o && release_waiting_i == '1);

endmodule
