  // EGRESS READY TOGGLE
  // Every X-engine drops tready in every other cycle. Inside a block each ready cycle must carry
  // a beat, so the egress path keeps the full rate of the ready cycles, and every block still
  // matches the model. The F-engines idle often enough that the egress is not the bottleneck.
  localparam int ToggleIdlePct = 60;
  localparam longint ToggleMinReady = 1000;

  bit     egress_toggle = 1'b0;
  bit     toggle_count_on = 1'b0;
  bit     toggle_clear = 1'b0;
  bit     toggle_in_block[P];
  longint toggle_ready[P];  // ready cycles inside a block
  longint toggle_missed[P];  // of those, cycles without a beat
  longint toggle_low[P];  // cycles with tready low
  longint toggle_cycles;  // cycles counted

  for (genvar g = 0; g < P; g++) begin : g_egress_toggle
    initial begin
      wait (egress_toggle);
      gen_port[g].u_xeng.mode = READY_BURST;
      gen_port[g].u_xeng.burst_on = 1;
      gen_port[g].u_xeng.burst_off = 1;
    end
  end

  always @(posedge clk) begin
    if (toggle_clear) toggle_cycles <= 0;
    else if (rst_n === 1'b1 && toggle_count_on) toggle_cycles <= toggle_cycles + 1;
    for (int p = 0; p < P; p++) begin
      if (toggle_clear) begin
        toggle_in_block[p] <= 1'b0;
        toggle_ready[p] <= 0;
        toggle_missed[p] <= 0;
        toggle_low[p] <= 0;
      end else if (rst_n !== 1'b1 || !toggle_count_on) begin
        toggle_in_block[p] <= 1'b0;
      end else begin
        if (!m_axis_tready[p]) toggle_low[p] <= toggle_low[p] + 1;
        if (toggle_in_block[p] && m_axis_tready[p]) begin
          toggle_ready[p] <= toggle_ready[p] + 1;
          if (m_axis_tvalid[p] !== 1'b1) toggle_missed[p] <= toggle_missed[p] + 1;
        end
        if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p]) toggle_in_block[p] <= !m_axis_tlast[p];
      end
    end
  end

  task automatic test_egress_toggle(bit fmt);
    cfg = make_cfg(fmt, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) port_idle_pct[p] = ToggleIdlePct;
    egress_toggle = 1'b1;
    random_skew(32);
    predict_from_plan(cfg);
    toggle_clear = 1'b1;
    @(posedge clk);
    toggle_clear = 1'b0;
    toggle_count_on = 1'b1;
    feng_go = 1'b1;
    wait_traffic();
    toggle_count_on = 1'b0;
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);

    for (int p = 0; p < P; p++) begin
      $display("egress %0d: %0d ready cycles inside blocks, %0d without a beat, tready low %0d of %0d cycles",
               p, toggle_ready[p], toggle_missed[p], toggle_low[p], toggle_cycles);
      check(toggle_ready[p] >= ToggleMinReady,
            $sformatf("egress %0d saw %0d ready cycles inside blocks, at least %0d expected", p,
                      toggle_ready[p], ToggleMinReady));
      check(toggle_missed[p] == 0,
            $sformatf("egress %0d left %0d ready cycles inside blocks without a beat", p,
                      toggle_missed[p]));
      check(2 * toggle_low[p] >= toggle_cycles - 2 && 2 * toggle_low[p] <= toggle_cycles + 2,
            $sformatf("egress %0d had tready low in %0d of %0d cycles, half expected", p,
                      toggle_low[p], toggle_cycles));
    end
  endtask

  initial begin
    wait (test_selected);
    if (test_name == "egress_toggle") begin
      test_claimed = 1'b1;
      test_egress_toggle(arg_fmt == 44);
      finish_test();
    end
  end
