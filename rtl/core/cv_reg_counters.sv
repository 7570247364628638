// Event counters, interrupt status, last event and corrected-copy records of the register file.
module cv_reg_counters
  import cv_pkg::*;
#(
    parameter int unsigned FIX_UNITS = 8
) (
    input logic clk,
    input logic rst_ni,
    input logic write_i,
    input logic [APB_ADDR_W-1:0] reg_addr_i,
    input logic [IRQ_BITS-1:0] write_bits_i,  // IRQ_STATUS bits to clear
           cv_event_if.sink  ranked_events,
    input logic full_reset_req_i,
    input logic [FIX_UNITS:0] unit_corrected_i,  // top bit: register file
    output logic [IRQ_BITS-1:0] irq_status_o,
    output logic [APB_DATA_W-1:0] read_word_o,
    output logic corrected_valid_o,
    output event_t corrected_event_o,
    output logic corrected_o
);

  // Counter order follows the register map.
  typedef enum int unsigned {
    CNT_ODD_LANE0,
    CNT_ODD_LANE1,
    CNT_ODD_LANE2,
    CNT_NO_MAJORITY,
    CNT_LANE_RSP,
    CNT_RSP_DROPPED,
    CNT_TMR_CORRECTED,
    CNT_SRAM_CE,
    CNT_SRAM_UE,
    CNT_PATROL_CE,
    CNT_PATROL_UE,
    CNT_MBU,
    CNT_CHECKPOINT,
    CNT_RESYNC,
    CNT_ROLLBACK,
    CNT_LANE_RESET,
    CNT_HELD_B_ERROR,
    CNT_STRIKE_LANE0,
    CNT_STRIKE_LANE1,
    CNT_STRIKE_LANE2,
    CNT_WDT_TIMEOUT,
    CNT_RETIRED,
    CNT_INJECTION,
    COUNTERS
  } counter_e;

  localparam int unsigned UNITS = FIX_UNITS + 1;
  localparam int unsigned UNIT_W = $clog2(UNITS);

  localparam int unsigned AMOUNT_W = $clog2(EVENT_SLOTS + 1);

  function automatic logic [APB_ADDR_W-1:0] counter_offset(int unsigned counter);
    if (counter < CNT_SRAM_CE) begin
      return REG_CNT_ODD_LANE0 + APB_ADDR_W'(4 * counter);
    end
    if (counter < CNT_CHECKPOINT) begin
      return REG_CNT_SRAM_CE + APB_ADDR_W'(4 * (counter - CNT_SRAM_CE));
    end
    if (counter < CNT_STRIKE_LANE0) begin
      return REG_CNT_CHECKPOINT + APB_ADDR_W'(4 * (counter - CNT_CHECKPOINT));
    end
    if (counter < CNT_INJECTION) begin
      return REG_CNT_STRIKE_LANE0 + APB_ADDR_W'(4 * (counter - CNT_STRIKE_LANE0));
    end
    return REG_CNT_INJECTION;
  endfunction

  function automatic logic counts_event(int unsigned counter, event_e kind,
                                        logic [LANE_W-1:0] lane);
    case (counter)
      CNT_ODD_LANE0, CNT_ODD_LANE1, CNT_ODD_LANE2:
      return (kind == EVT_ODD_LANE) && (lane == LANE_W'(counter - CNT_ODD_LANE0));
      CNT_NO_MAJORITY: return (kind == EVT_NO_MAJORITY) || (kind == EVT_DMR_MISMATCH);
      CNT_LANE_RSP: return kind == EVT_LANE_RSP_LOW;
      CNT_RSP_DROPPED: return (kind == EVT_RSP_DROPPED) || (kind == EVT_STRAY_RSP);
      CNT_SRAM_CE: return kind == EVT_SRAM_CE;
      CNT_SRAM_UE: return kind == EVT_SRAM_UE;
      CNT_PATROL_CE: return kind == EVT_PATROL_CE;
      CNT_PATROL_UE: return kind == EVT_PATROL_UE;
      CNT_MBU: return kind == EVT_MBU;
      CNT_CHECKPOINT: return kind == EVT_CHECKPOINT;
      CNT_RESYNC: return kind == EVT_RESYNC;
      CNT_ROLLBACK: return kind == EVT_ROLLBACK;
      CNT_LANE_RESET: return kind == EVT_LANE_RESET;
      CNT_HELD_B_ERROR: return kind == EVT_HELD_B_ERROR;
      CNT_STRIKE_LANE0, CNT_STRIKE_LANE1, CNT_STRIKE_LANE2:
      return (kind == EVT_STRIKE) && (lane == LANE_W'(counter - CNT_STRIKE_LANE0));
      CNT_WDT_TIMEOUT: return kind == EVT_WDT_TIMEOUT;
      CNT_RETIRED: return kind == EVT_LANE_RETIRED;
      CNT_INJECTION: return kind == EVT_INJECTION;
      default: return 1'b0;
    endcase
  endfunction

  // EVENT SLOTS IN PRIORITY ORDER
  logic   [EVENT_SLOTS-1:0] event_valid;
  event_t [EVENT_SLOTS-1:0] event_list;

  assign event_valid = ranked_events.valid;
  assign event_list  = ranked_events.event_rec;

  // CORRECTED COPIES PER UNIT
  // The flags come from deep decode logic, such as the checked SRAM queue heads, so they are
  // registered before they reach the counter adder and the edge detection.
  typedef struct packed {
    logic [UNITS-1:0] unit;
    logic [UNITS-1:0] unit_prev;
    logic [UNITS-1:0] pending;
    logic             send;
  } fix_t;

  fix_t fix_q;
  fix_t fix_d;
  logic [UNITS-1:0] rising;
  logic [UNITS-1:0] send_bit;
  logic [UNIT_W-1:0] send_unit;
  logic any_corrected;
  logic [3:0] corrected;

  assign rising = fix_q.unit & ~fix_q.unit_prev;
  assign any_corrected = |fix_q.unit;

  // Lowest pending unit first, one record a cycle.
  always_comb begin
    send_bit  = '0;
    send_unit = '0;
    for (int unit = UNITS - 1; unit >= 0; unit--) begin
      if (fix_q.pending[unit]) begin
        send_bit = '0;
        send_bit[unit] = 1'b1;
        send_unit = UNIT_W'(unit);
      end
    end
  end

  always_comb begin
    fix_d.unit = unit_corrected_i;
    fix_d.unit_prev = fix_q.unit;
    fix_d.pending = (fix_q.pending & ~send_bit) | rising;
    fix_d.send = |fix_q.pending;
  end

  cv_tmr_reg #(
      .WIDTH($bits(fix_t))
  ) u_fix (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (fix_d),
      .q_o        (fix_q),
      .corrected_o(corrected[0])
  );

  event_t fix_event_q;

  always_ff @(posedge clk) begin
    fix_event_q.kind <= EVT_TMR_CORRECTED;
    fix_event_q.lane <= '0;
    fix_event_q.addr <= AXI_ADDR_W'(send_unit);
    fix_event_q.syndrome <= '0;
  end

  assign corrected_valid_o = fix_q.send;
  assign corrected_event_o = fix_event_q;

  // INTERRUPT STATUS
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_status_d;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic full_reset_prev_q;

  always_comb begin
    irq_set = '0;
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (event_valid[slot]) begin
        case (event_list[slot].kind)
          EVT_ODD_LANE: irq_set[IRQ_ODD_LANE] = 1'b1;
          EVT_NO_MAJORITY, EVT_DMR_MISMATCH: irq_set[IRQ_NO_MAJORITY] = 1'b1;
          EVT_SRAM_CE, EVT_PATROL_CE: irq_set[IRQ_SRAM_CE] = 1'b1;
          EVT_SRAM_UE, EVT_PATROL_UE, EVT_QUEUE_UE: irq_set[IRQ_SRAM_UE] = 1'b1;
          EVT_MBU: irq_set[IRQ_MBU] = 1'b1;
          EVT_LANE_RSP_LOW: irq_set[IRQ_LANE_RSP] = 1'b1;
          EVT_RSP_DROPPED, EVT_STRAY_RSP: irq_set[IRQ_RSP_DROPPED] = 1'b1;
          EVT_RESYNC, EVT_ROLLBACK, EVT_LANE_RESET, EVT_REPLAY_ERROR, EVT_WDT_TIMEOUT,
              EVT_LANE_RETIRED, EVT_STEP_RETRY:
          irq_set[IRQ_RECOVERY] = 1'b1;
          EVT_LOG_OVERFLOW, EVT_HELD_B_ERROR: irq_set[IRQ_LOG] = 1'b1;
          default: ;
        endcase
      end
    end
    irq_set[IRQ_FULL_RESET] = full_reset_req_i && !full_reset_prev_q;
    irq_set[IRQ_TMR] = any_corrected;
  end

  assign irq_clear = (write_i && (reg_addr_i == REG_IRQ_STATUS)) ? write_bits_i : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  cv_tmr_reg #(
      .WIDTH(IRQ_BITS + 1)
  ) u_irq_status (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({irq_status_d, full_reset_req_i}),
      .q_o        ({irq_status_q, full_reset_prev_q}),
      .corrected_o(corrected[1])
  );

  assign irq_status_o = irq_status_q;

  // EVENT COUNTERS
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;
  logic [COUNTERS-1:0] counter_corrected;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [ AMOUNT_W-1:0] amount;
    logic [COUNTER_W-1:0] base;
    logic [  COUNTER_W:0] sum;

    always_comb begin
      amount = '0;
      if (counter == CNT_TMR_CORRECTED) begin
        amount = AMOUNT_W'(any_corrected);
      end else begin
        for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
          amount += AMOUNT_W'(event_valid[slot] &&
                              counts_event(counter, event_list[slot].kind, event_list[slot].lane));
        end
      end
    end

    // A write clears the counter before the events of the same cycle are added.
    assign base = (write_i && (reg_addr_i == counter_offset(counter))) ? '0 : counter_q[counter];
    assign sum  = {1'b0, base} + (COUNTER_W + 1)'(amount);

    cv_tmr_reg #(
        .WIDTH(COUNTER_W)
    ) u_count (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (1'b1),
        .d_i        (sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0]),
        .q_o        (counter_q[counter]),
        .corrected_o(counter_corrected[counter])
    );
  end

  assign corrected[2] = |counter_corrected;

  // LAST EVENT
  event_t last_event_q;
  event_t last_event_d;

  always_comb begin
    last_event_d = last_event_q;
    for (int slot = EVENT_SLOTS - 1; slot >= 0; slot--) begin
      if (event_valid[slot]) begin
        last_event_d = event_list[slot];
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_last_event (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (last_event_d),
      .q_o        (last_event_q),
      .corrected_o(corrected[3])
  );

  assign corrected_o = |corrected;

  // READ DATA
  logic [APB_DATA_W-1:0] info_word;

  always_comb begin
    info_word = '0;
    info_word[4:0] = last_event_q.kind;
    info_word[9:8] = last_event_q.lane;
    info_word[24:16] = last_event_q.syndrome;
  end

  always_comb begin
    read_word_o = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (reg_addr_i == counter_offset(counter)) begin
        read_word_o = counter_q[counter];
      end
    end
    case (reg_addr_i)
      REG_IRQ_STATUS: read_word_o = APB_DATA_W'(irq_status_q);
      REG_LAST_EVENT_ADDR_LO: read_word_o = last_event_q.addr[APB_DATA_W-1:0];
      REG_LAST_EVENT_ADDR_HI: read_word_o = APB_DATA_W'(last_event_q.addr[AXI_ADDR_W-1:APB_DATA_W]);
      REG_LAST_EVENT_INFO: read_word_o = info_word;
      default: ;
    endcase
  end

endmodule
