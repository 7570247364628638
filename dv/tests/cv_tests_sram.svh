  // SHARED SRAM ERRORS
  // A line is stored, upset in the SRAM while the lanes wait, and read back.
  localparam logic [AXI_ADDR_W-1:0] SRAM_UPSET_ADDR = SRAM_BASE + 48'h1_0480;

  task automatic wait_script_step(input int unsigned retired);
    wait (g_lane[0].u_core.retired >= retired && g_lane[1].u_core.retired >= retired &&
          g_lane[2].u_core.retired >= retired);
    @(negedge clk);
  endtask

  function automatic int unsigned sram_slverrs();
    return g_lane[0].u_core.slverr_reads + g_lane[0].u_core.slverr_writes;
  endfunction

  task automatic read_sram_counters(output logic [APB_DATA_W-1:0] access_ce,
                                    output logic [APB_DATA_W-1:0] access_ue,
                                    output logic [APB_DATA_W-1:0] patrol_ce,
                                    output logic [APB_DATA_W-1:0] patrol_ue);
    reg_read(REG_CNT_SRAM_CE, access_ce);
    reg_read(REG_CNT_SRAM_UE, access_ue);
    reg_read(REG_CNT_PATROL_CE, patrol_ce);
    reg_read(REG_CNT_PATROL_UE, patrol_ue);
  endtask

  task automatic test_sram_correct_on_read();
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] info;
    logic original;
    start_system(3'b111);
    wait_script_step(2);
    original = sram_bit(SRAM_UPSET_ADDR, 10);
    sram_flip(SRAM_UPSET_ADDR, 10);
    finish_traffic(3'b111);
    expect_equal("SLVERR seen by the lanes", 64'(sram_slverrs()), 0);
    expect_equal("upset bit written back corrected", 64'(sram_bit(SRAM_UPSET_ADDR, 10)),
                 64'(original));
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("one correction counted", access_ce + patrol_ce >= 1 && access_ce + patrol_ce <= 2);
    expect_equal("no uncorrectable error counted", 64'(access_ue + patrol_ue), 0);
    reg_read(REG_IRQ_STATUS, info);
    expect_true("IRQ_STATUS SRAM_CE", info[IRQ_SRAM_CE]);
    reg_read(REG_LAST_EVENT_INFO, info);
    expect_true("LAST_EVENT_INFO type SRAM_CE or PATROL_CE",
                info[4:0] == EVT_SRAM_CE || info[4:0] == EVT_PATROL_CE);
    expect_equal("LAST_EVENT_INFO syndrome {p, position}", 64'(info[24:16]),
                 64'({1'b1, 8'(data_position(10))}));
    expect_clean_counters();
  endtask

  task automatic test_sram_uncorrectable();
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [APB_DATA_W-1:0] info;
    logic first;
    logic second;
    start_system(3'b111);
    wait_script_step(2);
    sram_flip(SRAM_UPSET_ADDR, 10);
    sram_flip(SRAM_UPSET_ADDR, 77);
    first  = sram_bit(SRAM_UPSET_ADDR, 10);
    second = sram_bit(SRAM_UPSET_ADDR, 77);
    finish_traffic(3'b111);
    expect_true("SLVERR seen by the lanes", sram_slverrs() != 0);
    expect_true("uncorrectable codeword left as it was",
                sram_bit(SRAM_UPSET_ADDR, 10) == first && sram_bit(SRAM_UPSET_ADDR, 77) == second);
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("uncorrectable error counted", access_ue + patrol_ue >= 1);
    expect_equal("no correction counted", 64'(access_ce + patrol_ce), 0);
    reg_read(REG_IRQ_STATUS, info);
    expect_true("IRQ_STATUS SRAM_UE", info[IRQ_SRAM_UE]);
    expect_clean_counters();
  endtask

  // Two bits flipped in bytes 8 to 15, then bytes 0 to 7 are written: the write is refused
  // and the codeword keeps its raw bits. A full write afterwards replaces it.
  task automatic test_sram_partial_on_ue();
    logic [APB_DATA_W-1:0] access_ce;
    logic [APB_DATA_W-1:0] access_ue;
    logic [APB_DATA_W-1:0] patrol_ce;
    logic [APB_DATA_W-1:0] patrol_ue;
    logic [ECC_CODE_W-1:0] raw_before;
    logic [ECC_CODE_W-1:0] raw_after;
    start_system(3'b111);
    wait_script_step(2);
    sram_flip(SRAM_UPSET_ADDR, 70);
    sram_flip(SRAM_UPSET_ADDR, 101);
    for (int b = 0; b < ECC_CODE_W; b++) raw_before[b] = sram_bit(SRAM_UPSET_ADDR, b);
    wait_script_step(5);
    for (int b = 0; b < ECC_CODE_W; b++) raw_after[b] = sram_bit(SRAM_UPSET_ADDR, b);
    expect_equal("codeword raw bits after the refused partial write", 64'(raw_after ^ raw_before),
                 0);
    expect_equal("refused partial write seen by the lanes", 64'(g_lane[0].u_core.slverr_writes),
                 1);
    finish_traffic(3'b111);
    expect_equal("read of the uncorrectable codeword refused", 64'(g_lane[0].u_core.slverr_reads),
                 1);
    read_sram_counters(access_ce, access_ue, patrol_ce, patrol_ue);
    expect_true("partial write and read counted as SRAM_UE", access_ue >= 2);
    expect_clean_counters();
  endtask

  // SCRIPTS
  task automatic load_sram_script(input string name);
    case (name)
      "sram_read": begin
        script_op(0, OP_NC_STORE, 4'd2, SRAM_UPSET_ADDR, 8'd3, 3'd4, 0);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(2, OP_DELAY, 0, 0, 0, 0, 16'd400);
        script_op(3, OP_NC_LOAD, 4'd2, SRAM_UPSET_ADDR, 8'd3, 3'd4, 0);
        script_op(4, OP_FENCE, 0, 0, 0, 0, 0);
      end
      "sram_partial": begin
        script_op(0, OP_NC_STORE, 4'd2, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(1, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(2, OP_DELAY, 0, 0, 0, 0, 16'd400);
        script_op(3, OP_NC_STORE, 4'd3, SRAM_UPSET_ADDR, 8'd0, 3'd3, 0);
        script_op(4, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(5, OP_NC_LOAD, 4'd3, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(6, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(7, OP_NC_STORE, 4'd4, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(8, OP_FENCE, 0, 0, 0, 0, 0);
        script_op(9, OP_NC_LOAD, 4'd4, SRAM_UPSET_ADDR, 8'd0, 3'd4, 0);
        script_op(10, OP_FENCE, 0, 0, 0, 0, 0);
      end
      default: ;
    endcase
  endtask

  // TEST TABLE
  task automatic run_sram_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "sram_correct_on_read": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_correct_on_read();
      end
      "sram_uncorrectable": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_read");
        test_sram_uncorrectable();
      end
      "sram_partial_on_ue": begin
        profile = PROFILE_SCRIPT;
        load_sram_script("sram_partial");
        test_sram_partial_on_ue();
      end
      default: found = 1'b0;
    endcase
  endtask
