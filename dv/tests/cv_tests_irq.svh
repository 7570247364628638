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

  // TEST TABLE
  task automatic run_irq_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "irq_same_cycle": test_irq(0);
      "irq_skew_window": test_irq(1);
      "irq_halted": test_irq_halted();
      default: found = 1'b0;
    endcase
  endtask
