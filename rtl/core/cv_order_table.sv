// Table of open transactions with their ID, destination and age order.
module cv_order_table
  import cv_pkg::*;
#(
    parameter  int unsigned ENTRIES = ORDER_ENTRIES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    input  logic                               alloc_valid_i,
    output logic                               alloc_ready_o,
    input  dest_e                              alloc_dest_i,
    input  logic  [AXI_ID_W-1:0]               alloc_id_i,
    output logic  [   IDX_W-1:0]               alloc_idx_o,
    input  logic  [ ENTRIES-1:0]               mark_i,
    input  logic  [ ENTRIES-1:0]               free_i,
    output logic  [ ENTRIES-1:0]               valid_o,
    output logic  [ ENTRIES-1:0][AXI_ID_W-1:0] id_o,
    output logic  [ ENTRIES-1:0]               device_o,
    output logic  [ ENTRIES-1:0]               marked_o,
    output logic  [ ENTRIES-1:0][ ENTRIES-1:0] older_o,        // [a][b]: a allocated before b
    output logic                               corrected_o
);

  localparam int unsigned PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    dest_e               dest;
    logic                marked;
  } entry_t;

  // Index of the stored age bit of entries a < b.
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * ENTRIES - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  entry_t [ENTRIES-1:0] entry_q;
  entry_t [ENTRIES-1:0] entry_d;
  logic [PAIRS-1:0] age_q;
  logic [PAIRS-1:0] age_d;
  logic [ENTRIES-1:0] alloc_onehot;
  logic alloc_take;
  logic entry_corrected;
  logic age_corrected;

  // FREE ENTRY PICK
  always_comb begin
    alloc_onehot = '0;
    alloc_idx_o  = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!entry_q[entry].valid) begin
        alloc_onehot = '0;
        alloc_onehot[entry] = 1'b1;
        alloc_idx_o = IDX_W'(entry);
      end
    end
  end

  always_comb begin
    alloc_ready_o = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      alloc_ready_o |= !entry_q[entry].valid;
    end
  end

  assign alloc_take = alloc_valid_i && alloc_ready_o;

  // ENTRY UPDATE
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_d[entry] = entry_q[entry];
      if (alloc_take && alloc_onehot[entry]) begin
        entry_d[entry].valid  = 1'b1;
        entry_d[entry].id     = alloc_id_i;
        entry_d[entry].dest   = alloc_dest_i;
        entry_d[entry].marked = 1'b0;
      end else begin
        if (mark_i[entry]) begin
          entry_d[entry].marked = 1'b1;
        end
        if (free_i[entry]) begin
          entry_d[entry].valid = 1'b0;
        end
      end
    end
  end

  // AGE UPDATE
  // A new entry is younger than every other entry, valid or not. Stale bits of free entries are
  // rewritten when those entries are allocated.
  for (genvar a = 0; a < ENTRIES; a++) begin : g_age_row
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_age_col
      always_comb begin
        age_d[pair_index(a, b)] = age_q[pair_index(a, b)];
        if (alloc_take && alloc_onehot[a]) begin
          age_d[pair_index(a, b)] = 1'b0;
        end else if (alloc_take && alloc_onehot[b]) begin
          age_d[pair_index(a, b)] = 1'b1;
        end
      end

      assign older_o[a][b] = age_q[pair_index(a, b)];
      assign older_o[b][a] = !age_q[pair_index(a, b)];
    end
    assign older_o[a][a] = 1'b0;
  end

  // STATE
  cv_tmr_reg #(
      .WIDTH($bits(entry_q))
  ) u_entries (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (entry_d),
      .q_o        (entry_q),
      .corrected_o(entry_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(PAIRS)
  ) u_age (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (age_d),
      .q_o        (age_q),
      .corrected_o(age_corrected)
  );

  // OUTPUTS
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_out
    assign valid_o[entry]  = entry_q[entry].valid;
    assign id_o[entry]     = entry_q[entry].id;
    assign device_o[entry] = (entry_q[entry].dest == DEST_DEVICE);
    assign marked_o[entry] = entry_q[entry].marked;
  end

  assign corrected_o = entry_corrected || age_corrected;

endmodule
