  // INTERRUPTS
  // Rising edges on sys_irq_i while the lanes run; each is due c + 4 + O_i.
  task automatic drive_edge(input int unsigned line);
    @(negedge clk);
    sys_irq_i[line] = 1'b1;
    for (int lane = 0; lane < LANES; lane++) irq_due[lane].push_back(cycle + 4 + offset_of[lane]);
    @(negedge clk);
    sys_irq_i[line] = 1'b0;
  endtask

  task automatic test_irq(input int unsigned variant);
    int unsigned edges;
    start_system(3'b111);
    irq_timing_on = 1'b1;
    edges = 0;
    for (int round = 0; round < 40; round++) begin
      repeat (10 + (seed + round * 7) % 37) @(negedge clk);
      if (variant == 0) begin
        drive_edge(round % SYS_IRQ_W);
        edges++;
      end else begin
        // Edges of several lines one cycle apart land inside the skew window
        fork
          drive_edge(round % SYS_IRQ_W);
          begin
            @(negedge clk);
            drive_edge((round + 1) % SYS_IRQ_W);
          end
          begin
            repeat (2) @(negedge clk);
            drive_edge((round + 2) % SYS_IRQ_W);
          end
        join
        edges += 3;
      end
    end
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++) begin
      expect_equal($sformatf("lane %0d interrupt pulses", lane), 64'(irq_pulses_seen[lane]),
                   64'(edges));
      expect_equal($sformatf("lane %0d interrupts not delivered", lane), 64'(irq_due[lane].size()),
                   0);
    end
    expect_clean_counters();
  endtask

  // Edges while the lanes are halted wait for the restart R and arrive at lane-relative R + 1.
  task automatic test_irq_halted();
    int unsigned restart[LANES];
    logic [SYS_IRQ_W-1:0] seen[LANES];
    power_on_reset(10);
    configure_after_reset();
    repeat (20) @(negedge clk);
    sys_irq_i = 15'h0005;
    repeat (3) @(negedge clk);
    sys_irq_i = 15'h0000;
    repeat (3) @(negedge clk);
    sys_irq_i = 15'h0104;
    repeat (3) @(negedge clk);
    sys_irq_i = 15'h0000;
    for (int lane = 0; lane < LANES; lane++) begin
      restart[lane] = 0;
      seen[lane] = '0;
    end
    fork
      begin
        wait_running(3'b111);
      end
      for (int unsigned spin = 0; spin < 200_000; spin++) begin
        @(posedge clk);
        for (int lane = 0; lane < LANES; lane++) begin
          if (restart[lane] == 0 && !lane_reset_o[lane] && !lane_halt_o[lane])
            restart[lane] = cycle;
          if (lane_irq_o[lane][SYS_IRQ_W-1:0] != '0) begin
            expect_equal($sformatf("lane %0d pending interrupts at restart + 1", lane), 64'(cycle),
                         64'(restart[lane] + 1));
            seen[lane] |= lane_irq_o[lane][SYS_IRQ_W-1:0];
          end
        end
        if (seen[0] != '0 && seen[1] != '0 && seen[2] != '0) break;
      end
    join
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d lines delivered after halt", lane), 64'(seen[lane]),
                   64'(15'h0105));
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask

`ifndef CV_TB_GLS
  // SYNCHRONIZER UPSET
  // One flop of one copy of the sys_irq_i synchronizer is flipped at a random cycle from 4
  // before to 5 after an edge, on the edge's line or on another one. The two other copies
  // outvote it, so every edge is delivered once at c + 4 + O_i and no pulse is added.
  task automatic irq_sync_flip(input int unsigned copy, input int unsigned stage,
                               input int unsigned line);
    case (copy)
      0: u_dut.u_replicator.g_irq_sync[0].u_irq_sync.stage_q[stage][line] =
          !u_dut.u_replicator.g_irq_sync[0].u_irq_sync.stage_q[stage][line];
      1: u_dut.u_replicator.g_irq_sync[1].u_irq_sync.stage_q[stage][line] =
          !u_dut.u_replicator.g_irq_sync[1].u_irq_sync.stage_q[stage][line];
      default: u_dut.u_replicator.g_irq_sync[2].u_irq_sync.stage_q[stage][line] =
          !u_dut.u_replicator.g_irq_sync[2].u_irq_sync.stage_q[stage][line];
    endcase
  endtask

  task automatic test_irq_sync_upset();
    int unsigned stages;
    int unsigned edges;
    int unsigned same_line;
    void'($urandom(seed));
    stages = $bits(u_dut.u_replicator.g_irq_sync[0].u_irq_sync.stage_q) / SYS_IRQ_W;
    start_system(3'b111);
    irq_timing_on = 1'b1;
    edges = 0;
    same_line = 0;
    for (int round = 0; round < 60; round++) begin
      int unsigned line;
      int unsigned flip_line;
      int unsigned copy;
      int unsigned stage;
      int unsigned wait_flip;
      repeat (12 + $urandom % 30) @(negedge clk);
      line = $urandom % SYS_IRQ_W;
      flip_line = ($urandom % 2 == 0) ? line : $urandom % SYS_IRQ_W;
      copy = $urandom % 3;
      stage = $urandom % stages;
      wait_flip = 1 + $urandom % 10;
      if (flip_line == line) same_line++;

      // The edge is driven high in cycle T + 5 and the flip made in cycle T + wait_flip
      fork
        begin
          repeat (4) @(negedge clk);
          drive_edge(line);
        end
        begin
          repeat (wait_flip) @(negedge clk);
          irq_sync_flip(copy, stage, flip_line);
        end
      join
      edges++;
    end
    $display("INFO %0d synchronizer flips, %0d on the line of the edge, %0d stages", edges,
             same_line, stages);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++) begin
      expect_equal($sformatf("lane %0d interrupt pulses", lane), 64'(irq_pulses_seen[lane]),
                   64'(edges));
      expect_equal($sformatf("lane %0d interrupts not delivered", lane), 64'(irq_due[lane].size()),
                   0);
    end
    expect_clean_counters();
  endtask

`endif

  // TEST TABLE
  task automatic run_irq_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "irq_same_cycle": test_irq(0);
      "irq_skew_window": test_irq(1);
      "irq_halted": test_irq_halted();
`ifndef CV_TB_GLS
      "irq_sync_upset": test_irq_sync_upset();
`endif
      default: found = 1'b0;
    endcase
  endtask
