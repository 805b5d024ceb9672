  // BEAMFORMER SELECTION REGISTERS
  // Written from the interface specification, section Beamformer port (Selection registers,
  // Selection in the committed configuration, Counters and interrupt, Reset).
  localparam bit [31:0] BfSelMask = 32'h0000_FF07;
  localparam bit [31:0] BfRangeMask = 32'h1FFF_1FFF;

  function automatic bit [31:0] bf_sel_word(bit en, int stride, int offset);
    bit [31:0] w;
    w = '0;
    w[`EUF_BF_EN_BIT] = en;
    w[`EUF_BF_STRIDE_LSB+:2] = 2'(stride);
    w[`EUF_BF_OFFSET_LSB+:8] = 8'(offset);
    return w;
  endfunction

  function automatic bit [31:0] bf_range_word(int lo, int hi);
    bit [31:0] w;
    w = '0;
    w[`EUF_BF_LO_LSB+:13] = 13'(lo);
    w[`EUF_BF_HI_LSB+:13] = 13'(hi);
    return w;
  endfunction

  // The copies of the active selection, as tile 0's mode unit holds it.
  function automatic bit [31:0] bf_sel_of(logic [CfgW-1:0] c);
    return bf_sel_word(c[`EUF_CFG_BF_EN_BIT], int'(c[`EUF_CFG_BF_STRIDE_LSB+:2]),
                       int'(c[`EUF_CFG_BF_OFFSET_LSB+:8]));
  endfunction

  function automatic bit [31:0] bf_range_of(logic [CfgW-1:0] c);
    return bf_range_word(int'(c[`EUF_CFG_BF_LO_LSB+:13]), int'(c[`EUF_CFG_BF_HI_LSB+:13]));
  endfunction

  function automatic bit [31:0] active_of(logic [CfgW-1:0] c);
    bit [31:0] w;
    w = '0;
    w[`EUF_CTRL_RUN_BIT] = c[`EUF_CFG_RUN_BIT];
    w[`EUF_CTRL_FMT_BIT] = c[`EUF_CFG_FMT_BIT];
    w[`EUF_CTRL_SRC_LSB+:2] = c[`EUF_CFG_SRC_LSB+:2];
    w[`EUF_CTRL_EGR_BIT] = c[`EUF_CFG_EGR_BIT];
    w[`EUF_CTRL_RQ_BIT] = c[`EUF_CFG_RQ_BIT];
    w[`EUF_CTRL_DETECT_BIT] = c[`EUF_CFG_DETECT_BIT];
    w[`EUF_CTRL_ZERO_BIT] = c[`EUF_CFG_ZERO_BIT];
    w[`EUF_CTRL_CBLK_LSB+:5] = c[`EUF_CFG_CBLK_LSB+:5];
    return w;
  endfunction

  // ACTIVE COPY MONITOR
  // Every read of ACTIVE, BF_SEL_ACT or BF_RANGE_ACT must return the active configuration of
  // the cycle of its setup phase, which the central registers answer without a wait state.
  bit              bf_act_watch = 1'b0;
  logic [CfgW-1:0] bf_act_at_setup;
  bit   [    15:0] bf_act_addr;
  bit              bf_act_open = 1'b0;
  int              bf_act_reads = 0;
  int              bf_act_errors = 0;
  int              bf_act_changes_seen = 0;
  logic [CfgW-1:0] bf_act_last_read;

  always @(posedge clk) begin : bf_act_monitor
    if (rst_n !== 1'b1 || !bf_act_watch) begin
      bf_act_open <= 1'b0;
    end else begin
      if (apb_psel === 1'b1 && apb_penable === 1'b0 && apb_pwrite === 1'b0
          && (apb_paddr == `EUF_RA_ACTIVE || apb_paddr == `EUF_RA_BF_SEL_ACT
              || apb_paddr == `EUF_RA_BF_RANGE_ACT)) begin
        bf_act_open <= 1'b1;
        bf_act_addr <= apb_paddr;
        bf_act_at_setup <= obs_act_cfg[0+:CfgW];
      end
      if (bf_act_open && apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
        bit [31:0] expect_word;
        case (bf_act_addr)
          `EUF_RA_ACTIVE: expect_word = active_of(bf_act_at_setup);
          `EUF_RA_BF_SEL_ACT: expect_word = bf_sel_of(bf_act_at_setup);
          default: expect_word = bf_range_of(bf_act_at_setup);
        endcase
        bf_act_reads++;
        if (bf_act_reads > 1 && bf_act_at_setup !== bf_act_last_read) bf_act_changes_seen++;
        bf_act_last_read = bf_act_at_setup;
        if (apb_prdata !== expect_word || apb_pslverr !== 1'b0) begin
          bf_act_errors++;
          if (bf_act_errors <= 5)
            $display("%0t read of 0x%04h gave 0x%08h err %b, active value of its cycle 0x%08h",
                     $time, bf_act_addr, apb_prdata, apb_pslverr, expect_word);
        end
        bf_act_open <= 1'b0;
      end
    end
  end

  // ACCESS HELPERS
  task automatic bf_write_strobed(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe,
                                  bit expect_ok, string what);
    bit [31:0] unused;
    bit err;
    u_apb.transfer(1'b1, addr, data, strobe, unused, err);
    check(err == !expect_ok, $sformatf("%s: write 0x%08h to 0x%04h with strobes %b gave PSLVERR %0d",
                                       what, data, addr, strobe, err));
  endtask

  task automatic bf_read_refused(bit [15:0] addr, string what);
    bit [31:0] data;
    bit err;
    u_apb.read(addr, data, err);
    check(err && data == 0, $sformatf("%s: read of 0x%04h gave PSLVERR %0d and 0x%08h", what,
                                      addr, err, data));
  endtask

  // Offers an access in the cycle after rst_n rises, so that it waits for the first cycle with
  // PREADY high.
  task automatic bf_first_access(bit write, bit [15:0] addr, bit [31:0] wdata,
                                 output bit [31:0] rdata, output bit err);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    u_apb.transfer(write, addr, wdata, 4'hF, rdata, err);
  endtask

  task automatic test_bf_regs();
    bit [31:0] value;
    bit [31:0] status;
    bit err;
    bit [31:0] sel_word;
    bit [31:0] range_word;
    logic [CfgW-1:0] act_before;
    watchdog_limit = 200000;

    // RESET VALUES AND THE FIRST ACCESS
    reset_dut();
    bf_first_access(1'b0, `EUF_RA_BF_RANGE, '0, value, err);
    check(!err && value == 32'h1FFF_0000,
          $sformatf("first read after reset: BF_RANGE 0x%08h err %0d", value, err));
    u_apb.read_expect(`EUF_RA_BF_SEL, 32'h0, "BF_SEL after reset");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, 32'h0, "BF_SEL_ACT after reset");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, 32'h1FFF_0000, "BF_RANGE_ACT after reset");
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    u_apb.read_expect(`EUF_RA_ID, `EUF_ID_VALUE, "ID");
    for (int t = 0; t < P; t += (P > 1 ? P - 1 : 1)) begin
      for (int offset = `EUF_TA_FORKS; offset <= `EUF_TA_BF_MASKED; offset += 4) begin
        u_apb.read_tile(t, 8'(offset), value);
        check(value == 0, $sformatf("tile %0d counter 0x%02h reads %0d after reset", t, offset,
                                    value));
      end
    end

    // a write in the first cycle is taken
    bf_first_access(1'b1, `EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 40), value, err);
    check(!err, "first write after reset refused");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 40), "BF_SEL after the first write");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, 32'h0, "BF_SEL_ACT without a commit");
    bf_first_access(1'b1, `EUF_RA_BF_RANGE, bf_range_word(7, 9), value, err);
    check(!err, "first BF_RANGE write after reset refused");
    u_apb.read_expect(`EUF_RA_BF_SEL, 32'h0, "BF_SEL back at its reset value");
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(7, 9), "BF_RANGE after the first write");

    // ACCEPTED WRITES
    // Bits outside the fields read zero and are ignored.
    reset_dut();
    u_apb.write_ok(`EUF_RA_BF_SEL, 32'hFFFF_FFFF);
    u_apb.read_expect(`EUF_RA_BF_SEL, BfSelMask, "BF_SEL written with all ones");
    u_apb.write_ok(`EUF_RA_BF_RANGE, 32'hFFFF_FFFF);
    u_apb.read_expect(`EUF_RA_BF_RANGE, BfRangeMask, "BF_RANGE written with all ones");
    for (int stride = 0; stride < 4; stride++) begin
      int spacing = 32 << stride;
      sel_word = bf_sel_word(stride[0], stride, spacing - 1);
      u_apb.write_ok(`EUF_RA_BF_SEL, sel_word);
      u_apb.read_expect(`EUF_RA_BF_SEL, sel_word, "BF_SEL with BF_OFFSET at L - 1");
      u_apb.write_ok(`EUF_RA_BF_SEL, bf_sel_word(1'b1, stride, 0));
      u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, stride, 0), "BF_SEL with BF_OFFSET 0");
    end
    u_apb.write_ok(`EUF_RA_BF_RANGE, bf_range_word(100, 100));
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(100, 100), "BF_RANGE with BF_LO = BF_HI");
    u_apb.write_ok(`EUF_RA_BF_RANGE, bf_range_word(0, 8191));

    // REFUSALS
    // BF_OFFSET of L or more for each stride
    sel_word = bf_sel_word(1'b1, 0, 3);
    u_apb.write_ok(`EUF_RA_BF_SEL, sel_word);
    for (int stride = 0; stride < 3; stride++) begin
      u_apb.write_refused(`EUF_RA_BF_SEL, bf_sel_word(1'b1, stride, 32 << stride),
                          "BF_OFFSET equal to L");
      u_apb.write_refused(`EUF_RA_BF_SEL, bf_sel_word(1'b0, stride, 255), "BF_OFFSET 255");
      u_apb.read_expect(`EUF_RA_BF_SEL, sel_word, "BF_SEL after a refused write");
    end

    // BF_LO above BF_HI
    range_word = bf_range_word(200, 300);
    u_apb.write_ok(`EUF_RA_BF_RANGE, range_word);
    u_apb.write_refused(`EUF_RA_BF_RANGE, bf_range_word(301, 300), "BF_LO one above BF_HI");
    u_apb.write_refused(`EUF_RA_BF_RANGE, bf_range_word(8191, 0), "BF_LO 8191, BF_HI 0");
    u_apb.read_expect(`EUF_RA_BF_RANGE, range_word, "BF_RANGE after refused writes");

    // the active copies are read-only
    u_apb.write_refused(`EUF_RA_BF_SEL_ACT, sel_word, "BF_SEL_ACT");
    u_apb.write_refused(`EUF_RA_BF_RANGE_ACT, range_word, "BF_RANGE_ACT");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, 32'h0, "BF_SEL_ACT after a refused write");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, 32'h1FFF_0000, "BF_RANGE_ACT after a refused write");

    // the end of the central space
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, 32'h1FFF_0000, "last central register");
    bf_read_refused(16'h0050, "first address past the central space");
    u_apb.write_refused(16'h0050, 32'h1, "first address past the central space");
    bf_read_refused(16'h004E, "unaligned BF_RANGE_ACT");
    bf_read_refused(16'h0FFC, "last address below the tile windows");

    // BYTE WRITES
    // The merged word is checked, so a single lane can be refused by the other lanes' fields.
    u_apb.write_ok(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 0, 0));
    bf_write_strobed(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 3, 40), 4'b0010, 1'b0,
                     "BF_OFFSET 40 under BF_STRIDE 0");
    u_apb.read_expect(`EUF_RA_BF_SEL, 32'h0, "BF_SEL after the refused lane");
    bf_write_strobed(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 200), 4'b0001, 1'b1, "BF_STRIDE lane");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 0), "lane 0 alone");
    bf_write_strobed(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 0, 40), 4'b0010, 1'b1, "BF_OFFSET lane");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 40), "lane 1 alone");
    bf_write_strobed(`EUF_RA_BF_SEL, 32'hFFFF_0000, 4'b1100, 1'b1, "upper lanes");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 40), "upper lanes change nothing");
    bf_write_strobed(`EUF_RA_BF_SEL, 32'h0, 4'b0000, 1'b1, "no lane");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 1, 40), "no lane changes nothing");

    // A range moved wholly above its old BF_HI is refused low half first and taken high half
    // first.
    u_apb.write_ok(`EUF_RA_BF_RANGE, bf_range_word(0, 100));
    bf_write_strobed(`EUF_RA_BF_RANGE, bf_range_word(200, 300), 4'b0011, 1'b0,
                     "BF_LO above the old BF_HI");
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(0, 100), "BF_RANGE after the refused half");
    bf_write_strobed(`EUF_RA_BF_RANGE, bf_range_word(200, 300), 4'b1100, 1'b1, "BF_HI half");
    bf_write_strobed(`EUF_RA_BF_RANGE, bf_range_word(200, 300), 4'b0011, 1'b1, "BF_LO half");
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(200, 300), "range moved high half first");
    bf_write_strobed(`EUF_RA_BF_RANGE, bf_range_word(0, 5000), 4'b1000, 1'b1, "BF_HI top lane");
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(200, (300 & 'hFF) | (5000 & 'h1F00)),
                      "one lane of BF_HI");

    // BF_DROP in IRQ_ENABLE and IRQ_STATUS, lane 1
    bf_write_strobed(`EUF_RA_IRQ_ENABLE, 32'h0000_0200, 4'b0010, 1'b1, "IRQ_ENABLE lane 1");
    u_apb.read_expect(`EUF_RA_IRQ_ENABLE, 32'h0000_0200, "IRQ_ENABLE with BF_DROP");
    bf_write_strobed(`EUF_RA_IRQ_ENABLE, 32'h0000_0000, 4'b0001, 1'b1, "IRQ_ENABLE lane 0");
    u_apb.read_expect(`EUF_RA_IRQ_ENABLE, 32'h0000_0200, "lane 0 leaves BF_DROP enabled");
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'hFFFF_FFFF);
    u_apb.read_expect(`EUF_RA_IRQ_ENABLE, 32'h0000_03FF, "IRQ_ENABLE holds ten causes");
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h0);

    // TILE WINDOW
    for (int t = 0; t < P; t++) begin
      for (int offset = `EUF_TA_FORKS; offset <= `EUF_TA_BF_MASKED; offset += 4) begin
        u_apb.read_tile(t, 8'(offset), value);
        check(value == 0, $sformatf("tile %0d counter 0x%02h reads %0d without copies", t,
                                    offset, value));
        u_apb.write_refused(u_apb.tile_addr(t, 8'(offset)), 32'h1, "beamformer counter");
      end
      bf_read_refused(u_apb.tile_addr(t, 8'hD8), "tile offset 0xD8");
    end

    // SELECTION THROUGH A COMMIT
    // On an idle fabric the commit activates at the end of its nack window. The shadow reads
    // back at once, and the active copies follow ACTIVE.
    bf_act_watch = 1'b1;
    sel_word = bf_sel_word(1'b1, 2, 77);
    range_word = bf_range_word(16, 4000);
    u_apb.write_ok(`EUF_RA_BF_SEL, sel_word);
    u_apb.write_ok(`EUF_RA_BF_RANGE, range_word);
    u_apb.write_ok(`EUF_RA_CTRL, u_apb.ctrl_word(1'b1, 1'b0, 0, 0, Channels));
    u_apb.write_ok(`EUF_RA_STS_LO, StartTs[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, StartTs[63:32]);
    u_apb.write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
    do begin
      u_apb.read_ok(`EUF_RA_BF_SEL_ACT, value);
      u_apb.read_ok(`EUF_RA_ACTIVE, value);
      u_apb.read_ok(`EUF_RA_BF_RANGE_ACT, value);
      u_apb.read_ok(`EUF_RA_STATUS, status);
    end while (status[`EUF_ST_PENDING_BIT]);
    check(status[`EUF_ST_APPLIED_BIT], $sformatf("selection commit not applied, STATUS 0x%08h",
                                                status));
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, sel_word, "BF_SEL_ACT after the commit");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, range_word, "BF_RANGE_ACT after the commit");
    for (int t = 0; t < P; t++) begin
      logic [CfgW-1:0] c = obs_act_cfg[t*CfgW+:CfgW];
      check(bf_sel_of(c) == sel_word && bf_range_of(c) == range_word,
            $sformatf("tile %0d holds selection 0x%08h 0x%08h", t, bf_sel_of(c), bf_range_of(c)));
    end

    // WRITES WHILE PENDING
    // With run set and silent links the pointer stays at START_TS, so a commit for a later
    // START_TS stays armed until a halt makes the fabric idle and lets it activate.
    u_apb.write_ok(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 0, 9));
    u_apb.write_ok(`EUF_RA_BF_RANGE, bf_range_word(0, 1023));
    u_apb.write_ok(`EUF_RA_STS_LO, StartTs[31:0] + 32'h1000);
    u_apb.write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
    u_apb.write_refused(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 3, 1), "BF_SEL while pending");
    u_apb.write_refused(`EUF_RA_BF_RANGE, bf_range_word(5, 6), "BF_RANGE while pending");
    bf_write_strobed(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 0, 9), 4'b0001, 1'b0,
                     "BF_SEL lane 0 while pending");
    repeat (400) @(posedge clk);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_PENDING_BIT], $sformatf("the commit is not held, STATUS 0x%08h",
                                                status));
    u_apb.write_refused(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 3, 1), "BF_SEL while armed");
    u_apb.write_refused(`EUF_RA_BF_RANGE, bf_range_word(5, 6), "BF_RANGE while armed");
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b1, 0, 9), "BF_SEL kept while pending");
    u_apb.read_expect(`EUF_RA_BF_RANGE, bf_range_word(0, 1023), "BF_RANGE kept while pending");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, sel_word, "BF_SEL_ACT before the activation");
    act_before = obs_act_cfg[0+:CfgW];
    u_apb.halt();
    do begin
      u_apb.read_ok(`EUF_RA_BF_RANGE_ACT, value);
      u_apb.read_ok(`EUF_RA_BF_SEL_ACT, value);
      u_apb.read_ok(`EUF_RA_ACTIVE, value);
      u_apb.read_ok(`EUF_RA_STATUS, status);
    end while (status[`EUF_ST_PENDING_BIT]);
    check(status[`EUF_ST_APPLIED_BIT], $sformatf("held commit not applied, STATUS 0x%08h",
                                                status));
    check(obs_act_cfg[0+:CfgW] !== act_before, "the held commit changed the active configuration");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, bf_sel_word(1'b1, 0, 9),
                      "the commit uses the selection of its commit window");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, bf_range_word(0, 1023), "BF_RANGE_ACT of the commit");

    // a write after the applied commit goes to the next one
    u_apb.write_ok(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 1, 63));
    u_apb.read_expect(`EUF_RA_BF_SEL, bf_sel_word(1'b0, 1, 63), "BF_SEL after the commit");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, bf_sel_word(1'b1, 0, 9), "BF_SEL_ACT until a commit");

    // a selection change alone is no layout change, so it is never refused
    u_apb.write_ok(`EUF_RA_STS_LO, StartTs[31:0]);
    u_apb.commit(1'b1, status);
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, bf_sel_word(1'b0, 1, 63), "selection change applied");

    bf_act_watch = 1'b0;
    $display("bf regs: %0d reads of the active copies checked, %0d across a change",
             bf_act_reads, bf_act_changes_seen);
    check(bf_act_errors == 0, $sformatf("%0d reads of the active copies differ from their cycle",
                                        bf_act_errors));
    check(bf_act_reads > 20 && bf_act_changes_seen >= 2,
          "the active copies were read on both sides of the activations");
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_APPLIED] && !value[`EUF_IRQ_REFUSED] && !value[`EUF_IRQ_BF_DROP],
          $sformatf("IRQ_STATUS 0x%08h", value));
  endtask

  `EUF_TOP_TEST("bf_regs", test_bf_regs())
