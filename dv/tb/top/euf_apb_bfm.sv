`include "euf_defs.vh"

module euf_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        m_apb_psel,
    output logic        m_apb_penable,
    output logic        m_apb_pwrite,
    output logic [15:0] m_apb_paddr,
    output logic [31:0] m_apb_pwdata,
    output logic [ 3:0] m_apb_pstrb,
    output logic [ 2:0] m_apb_pprot,
    input  logic [31:0] m_apb_prdata,
    input  logic        m_apb_pready,
    input  logic        m_apb_pslverr
);

  import euf_tb_pkg::*;

  int idle_max;  // random idle cycles between transfers
  int timeout_cycles;
  int transfers;
  int wait_states;
  int last_cycles;  // setup phase to the PREADY cycle, both counted
  int max_tile_cycles;

  initial begin
    m_apb_psel = 1'b0;
    m_apb_penable = 1'b0;
    m_apb_pwrite = 1'b0;
    m_apb_paddr = '0;
    m_apb_pwdata = '0;
    m_apb_pstrb = '0;
    m_apb_pprot = '0;
    idle_max = 0;
    timeout_cycles = 20000;
    transfers = 0;
    wait_states = 0;
    last_cycles = 0;
    max_tile_cycles = 0;
  end

  // ONE TRANSFER
  // The setup phase is driven at once, so a caller that starts right after an edge gets its
  // access offered in that same cycle.
  task automatic transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit err);
    int waited;
    m_apb_psel    <= 1'b1;
    m_apb_penable <= 1'b0;
    m_apb_pwrite  <= write;
    m_apb_paddr   <= addr;
    m_apb_pwdata  <= write ? wdata : $urandom;
    m_apb_pstrb   <= write ? strb : 4'b0000;
    m_apb_pprot   <= 3'b000;
    @(posedge clk);
    m_apb_penable <= 1'b1;
    @(posedge clk);
    waited = 0;
    while (m_apb_pready !== 1'b1) begin
      if (waited == timeout_cycles) begin
        $fatal(1, "APB %s of 0x%04h got no PREADY in %0d cycles", write ? "write" : "read", addr,
               timeout_cycles);
      end
      waited++;
      @(posedge clk);
    end
    wait_states += waited;
    last_cycles = waited + 2;
    if (addr >= `EUF_RA_TILE_BASE && last_cycles > max_tile_cycles) max_tile_cycles = last_cycles;
    rdata = m_apb_prdata;
    err = m_apb_pslverr;
    if ($isunknown(err) || (!write && $isunknown(rdata))) begin
      note_fail($sformatf("APB %s of 0x%04h returned unknown bits", write ? "write" : "read",
                          addr));
    end
    transfers++;
    m_apb_psel    <= 1'b0;
    m_apb_penable <= 1'b0;

    // Wait half a cycle so that a back-to-back transfer does not schedule a second update of
    // psel in the same time step, which one simulator drops.
    @(negedge clk);
    if (idle_max > 0) repeat ($urandom % (idle_max + 1)) @(posedge clk);
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data, output bit err);
    bit [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  // CHECKED ACCESSES
  task automatic write_ok(bit [15:0] addr, bit [31:0] data);
    bit err;
    write(addr, data, err);
    check(!err, $sformatf("APB write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task automatic read_ok(bit [15:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    check(!err, $sformatf("APB read of 0x%04h refused", addr));
  endtask

  task automatic read_expect(bit [15:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    read_ok(addr, data);
    check(data == value, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  // CONFIGURATION
  function automatic bit [31:0] ctrl_word(bit run, bit fmt, int scode, int ecode, int channels);
    bit [31:0] w;
    w = '0;
    w[`EUF_CTRL_RUN_BIT] = run;
    w[`EUF_CTRL_FMT_BIT] = fmt;
    w[`EUF_CTRL_SRC_LSB+:2] = scode[1:0];
    w[`EUF_CTRL_EGR_BIT] = ecode[0];
    w[`EUF_CTRL_CBLK_LSB+:5] = 5'(channels / 512);
    return w;
  endfunction

  task automatic configure(bit run, bit fmt, int scode, int ecode, int channels,
                           longint unsigned start_ts, int drain, int lto);
    write_ok(`EUF_RA_CTRL, ctrl_word(run, fmt, scode, ecode, channels));
    write_ok(`EUF_RA_STS_LO, start_ts[31:0]);
    write_ok(`EUF_RA_STS_HI, start_ts[63:32]);
    write_ok(`EUF_RA_DRAIN, 32'(drain));
    write_ok(`EUF_RA_LTO, 32'(lto));
  endtask

  // Commit and poll STATUS until the commit is no longer pending.
  task automatic commit(bit expect_applied, output bit [31:0] status);
    int polls;
    write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
    polls = 0;
    do begin
      read_ok(`EUF_RA_STATUS, status);
      polls++;
    end while (status[`EUF_ST_PENDING_BIT] && polls < 500);
    check(!status[`EUF_ST_PENDING_BIT], "commit still pending after 500 STATUS polls");
    if (expect_applied) begin
      check(status[`EUF_ST_APPLIED_BIT] && !status[`EUF_ST_REFUSED_BIT],
            $sformatf("commit not applied, STATUS 0x%08h", status));
    end else begin
      check(status[`EUF_ST_REFUSED_BIT], $sformatf("commit not refused, STATUS 0x%08h", status));
    end
  endtask

  task automatic halt();
    write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_HALT_BIT);
  endtask

  function automatic bit [15:0] tile_addr(int tile, bit [7:0] offset);
    return `EUF_RA_TILE_BASE + 16'(tile * 16'h100) + 16'(offset);
  endfunction

  task automatic read_tile(int tile, bit [7:0] offset, output bit [31:0] data);
    read_ok(tile_addr(tile, offset), data);
  endtask

  task automatic write_tile(int tile, bit [7:0] offset, bit [31:0] data);
    write_ok(tile_addr(tile, offset), data);
  endtask

  // A write that the block must refuse, with the reason in the failure message.
  task automatic write_refused(bit [15:0] addr, bit [31:0] data, string what);
    bit err;
    write(addr, data, err);
    check(err, $sformatf("%s: write 0x%08h to 0x%04h not refused", what, data, addr));
  endtask

  // SCHEDULE TABLES
  task automatic write_sched(int tile, int slot, int entry);
    write_tile(tile, `EUF_TA_SCHED + 8'(4 * slot), 32'(entry));
  endtask

  task automatic read_sched(int tile, int slot, bit active, output int entry);
    bit [31:0] data;
    read_tile(tile, (active ? `EUF_TA_SCHED_ACT : `EUF_TA_SCHED) + 8'(4 * slot), data);
    check(data[31:4] == 0, $sformatf("tile %0d schedule entry %0d reads 0x%08h, above bits 3:0",
                                     tile, slot, data));
    entry = int'(data[3:0]);
  endtask

  // Commit request alone, for tests that act while the commit is pending.
  task automatic request_commit();
    write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
  endtask

endmodule
