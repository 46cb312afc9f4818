// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset;

  import mfrb_pkg::*;
  import mfrb_cfg_pkg::*;
  import mfrb_reg_pkg::*;

  localparam int ResetCycles = 8;
  localparam int IdleCycles = 200;
  localparam int TrafficCycles = 600;
  localparam int AfterCycles = 600;
  localparam int DataBeats = NUM_CHANNELS / IN_BYTES;
  localparam int ReadLatency = 12;
  localparam logic [15:0] Magic = 16'hFB5C;
  localparam logic [7:0] Version = 8'h01;

  logic                  clk;
  logic                  rst_n;
  logic [ IN_DATA_W-1:0] s_axis_tdata;
  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic                  s_axis_tlast;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic                  m_axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  mfrb_top u_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // Testbench state
  string phase;
  int    errors;
  int    cycle;
  bit    checking;
  bit    stream_on;
  bit    apb_on;

  // Transfers seen just before each rising edge
  bit    stream_taken;
  bit    apb_done;
  bit    aw_taken;
  bit    w_taken;
  bit    w_last_taken;
  bit    b_taken;
  bit    ar_taken;
  bit    r_taken;
  bit    axis_taken;

  // Transfer counts
  int    beats_in;
  int    packets_in;
  int    apb_accesses;
  int    aw_count;
  int    w_count;
  int    b_count;
  int    ar_count;
  int    r_count;
  int    axis_count;
  int    unknown_data;

  // Stream source
  int    beat;
  int    beam;
  longint unsigned seq;

  // APB master
  int    apb_state;
  int    apb_step;

  // Memory responder
  logic  [AXI_ID_W-1:0] aw_ids[$];
  logic  [AXI_ID_W-1:0] b_ids[$];
  logic  [AXI_ID_W-1:0] ar_ids[$];
  int    ar_beats[$];
  int    ar_due[$];
  int    r_beat;
  int    w_bursts;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Report an output that is not 0 or 1
  task automatic check_known(input string name, input logic value);
    if ($isunknown(value)) begin
      if (errors < 20) begin
        $display("FAIL: %s is %b %s, cycle %0d", name, value, phase, cycle);
      end
      errors++;
    end
  endtask

  task automatic check_field(input string name, input logic valid, input logic [63:0] value);
    if (valid === 1'b1 && $isunknown(value)) begin
      if (errors < 20) begin
        $display("FAIL: %s is unknown while valid %s, cycle %0d", name, phase, cycle);
      end
      errors++;
    end
  endtask

  task automatic check_controls();
    check_known("s_axis_tready", s_axis_tready);
    check_known("m_axi_awvalid", m_axi_awvalid);
    check_known("m_axi_wvalid", m_axi_wvalid);
    check_known("m_axi_bready", m_axi_bready);
    check_known("m_axi_arvalid", m_axi_arvalid);
    check_known("m_axi_rready", m_axi_rready);
    check_known("m_axis_tvalid", m_axis_tvalid);
    check_known("pready", pready);
    check_known("pslverr", pslverr);
    check_known("irq", irq);
    check_field("m_axi_awid", m_axi_awvalid, 64'(m_axi_awid));
    check_field("m_axi_awaddr", m_axi_awvalid, 64'(m_axi_awaddr));
    check_field("m_axi_awlen", m_axi_awvalid, 64'(m_axi_awlen));
    check_field("m_axi_awsize", m_axi_awvalid, 64'(m_axi_awsize));
    check_field("m_axi_awburst", m_axi_awvalid, 64'(m_axi_awburst));
    check_field("m_axi_wstrb", m_axi_wvalid, 64'(m_axi_wstrb));
    check_field("m_axi_wlast", m_axi_wvalid, 64'(m_axi_wlast));
    check_field("m_axi_arid", m_axi_arvalid, 64'(m_axi_arid));
    check_field("m_axi_araddr", m_axi_arvalid, 64'(m_axi_araddr));
    check_field("m_axi_arlen", m_axi_arvalid, 64'(m_axi_arlen));
    check_field("m_axi_arsize", m_axi_arvalid, 64'(m_axi_arsize));
    check_field("m_axi_arburst", m_axi_arvalid, 64'(m_axi_arburst));
    check_field("m_axis_tlast", m_axis_tvalid, 64'(m_axis_tlast));
    check_field("prdata", psel && penable && !pwrite && pready, 64'(prdata));
    if ((m_axi_wvalid === 1'b1 && $isunknown(
            m_axi_wdata
        )) || (m_axis_tvalid === 1'b1 && $isunknown(
            m_axis_tdata
        ))) begin
      unknown_data++;
    end
  endtask

  // Watch the outputs once they have settled after each rising edge
  always @(negedge clk) begin
    if (checking) begin
      check_controls();
    end
    cycle++;
  end

  // Sample the handshakes just before the next rising edge
  always @(negedge clk) begin
    #0.8;
    stream_taken = rst_n === 1'b1 && s_axis_tvalid && s_axis_tready === 1'b1;
    apb_done = psel && penable && pready === 1'b1;
    aw_taken = rst_n === 1'b1 && m_axi_awvalid === 1'b1 && m_axi_awready;
    w_taken = rst_n === 1'b1 && m_axi_wvalid === 1'b1 && m_axi_wready;
    w_last_taken = w_taken && m_axi_wlast === 1'b1;
    b_taken = rst_n === 1'b1 && m_axi_bvalid && m_axi_bready === 1'b1;
    ar_taken = rst_n === 1'b1 && m_axi_arvalid === 1'b1 && m_axi_arready;
    r_taken = rst_n === 1'b1 && m_axi_rvalid && m_axi_rready === 1'b1;
    axis_taken = rst_n === 1'b1 && m_axis_tvalid === 1'b1 && m_axis_tready;
    if (stream_taken) beats_in++;
    if (stream_taken && s_axis_tlast) packets_in++;
    if (apb_done) apb_accesses++;
    if (aw_taken) aw_count++;
    if (w_taken) w_count++;
    if (b_taken) b_count++;
    if (ar_taken) ar_count++;
    if (r_taken) r_count++;
    if (axis_taken) axis_count++;
  end

  // Drive spectra of every beam in turn, one header and the data beats each.
  // A reset drops the packet in flight, and the next one starts with its header.
  always @(negedge clk) begin
    if (stream_taken) begin
      if (beat == DataBeats) begin
        beat = 0;
        beam = (beam + 1) % NUM_BEAMS;
        if (beam == 0) begin
          seq++;
        end
      end else begin
        beat++;
      end
    end
    if (!stream_on || rst_n !== 1'b1) begin
      beat = 0;
      s_axis_tvalid <= 1'b0;
      s_axis_tlast  <= 1'b0;
      s_axis_tdata  <= '0;
    end else if (beat == 0) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tlast  <= 1'b0;
      s_axis_tdata  <= {16'h0, 16'(NUM_CHANNELS), 16'h0, seq[47:0], 8'(beam), Version, Magic};
    end else begin
      s_axis_tvalid <= 1'b1;
      s_axis_tlast  <= beat == DataBeats;
      s_axis_tdata  <= {$urandom, $urandom, $urandom, $urandom};
    end
  end

  // Run APB accesses back to back: enable intake, then read the status,
  // the FIFO level and a counter and rewrite the interrupt enables
  always @(negedge clk) begin
    if (apb_done) begin
      apb_state = 0;
      apb_step++;
    end
    if (!apb_on) begin
      apb_state = 0;
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (apb_state == 0) begin
      apb_state = 1;
      psel    <= 1'b1;
      penable <= 1'b0;
      pstrb   <= 4'hF;
      pprot   <= 3'b000;
      case (apb_step % 5)
        0: begin
          pwrite <= 1'b1;
          paddr  <= REG_CONTROL;
          pwdata <= 32'h1;
        end
        1: begin
          pwrite <= 1'b0;
          paddr  <= REG_STATUS;
          pwdata <= '0;
        end
        2: begin
          pwrite <= 1'b0;
          paddr  <= REG_IN_FIFO_LEVEL;
          pwdata <= '0;
        end
        3: begin
          pwrite <= 1'b1;
          paddr  <= REG_IRQ_ENABLE;
          pwdata <= 32'(apb_step);
        end
        default: begin
          pwrite <= 1'b0;
          paddr  <= REG_CNT_BASE;
          pwdata <= '0;
        end
      endcase
    end else begin
      penable <= 1'b1;
    end
  end

  // Answer the memory port in order. Every queue is dropped in reset, as the
  // memory outside must drop every transaction in flight with it.
  always @(negedge clk) begin
    if (aw_taken) begin
      aw_ids.push_back(m_axi_awid);
    end
    if (w_last_taken) begin
      w_bursts++;
    end
    while (aw_ids.size() > 0 && w_bursts > 0) begin
      b_ids.push_back(aw_ids.pop_front());
      w_bursts--;
    end
    if (b_taken) begin
      void'(b_ids.pop_front());
    end
    if (ar_taken) begin
      ar_ids.push_back(m_axi_arid);
      ar_beats.push_back(int'(m_axi_arlen) + 1);
      ar_due.push_back(cycle + ReadLatency);
    end
    if (r_taken) begin
      r_beat++;
      if (r_beat == ar_beats[0]) begin
        r_beat = 0;
        void'(ar_ids.pop_front());
        void'(ar_beats.pop_front());
        void'(ar_due.pop_front());
      end
    end
    if (rst_n !== 1'b1) begin
      aw_ids.delete();
      b_ids.delete();
      ar_ids.delete();
      ar_beats.delete();
      ar_due.delete();
      w_bursts = 0;
      r_beat   = 0;
    end

    m_axi_awready <= 1'b1;
    m_axi_wready  <= 1'b1;
    m_axi_arready <= 1'b1;
    m_axis_tready <= ($urandom % 4) != 0;
    m_axi_bvalid  <= b_ids.size() > 0;
    m_axi_bid     <= (b_ids.size() > 0) ? b_ids[0] : '0;
    m_axi_bresp   <= '0;
    if (ar_ids.size() > 0 && cycle >= ar_due[0]) begin
      m_axi_rvalid <= 1'b1;
      m_axi_rid    <= ar_ids[0];
      m_axi_rlast  <= r_beat + 1 == ar_beats[0];
      m_axi_rdata  <= {16{$urandom}};
    end else begin
      m_axi_rvalid <= 1'b0;
      m_axi_rid    <= '0;
      m_axi_rlast  <= 1'b0;
      m_axi_rdata  <= '0;
    end
    m_axi_rresp <= '0;
  end

  task automatic run_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic report(input string name);
    $display(
        "gate_reset: %s at cycle %0d, %0d errors, %0d beats and %0d packets in, %0d APB accesses",
        name, cycle, errors, beats_in, packets_in, apb_accesses);
    $display(
        "gate_reset:   AW %0d, W %0d, B %0d, AR %0d, R %0d, m_axis %0d, %0d beats with unknown data",
        aw_count, w_count, b_count, ar_count, r_count, axis_count, unknown_data);
  endtask

  // Assert reset from X, run traffic, reset again in the middle of it
  initial begin
    $timeformat(-9, 1, " ns", 0);
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    stream_on = 1'b0;
    apb_on = 1'b0;
    beat = 0;
    beam = 0;
    seq = 0;
    apb_state = 0;
    apb_step = 0;
    r_beat = 0;
    w_bursts = 0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // First reset, from X
    phase = "in the first reset";
    rst_n = 1'bx;
    #3.3 rst_n = 1'b0;
    $display("gate_reset: reset asserted from X at %0t", $time);
    @(negedge clk);
    checking = 1'b1;
    run_cycles(ResetCycles);
    #0.3 rst_n = 1'b1;
    $display("gate_reset: reset released at %0t", $time);

    // Idle, then an APB access in the first cycle after release
    phase  = "after the first reset";
    apb_on = 1'b1;
    run_cycles(IdleCycles);
    report("idle after the first reset");

    // Traffic on every port
    phase = "in traffic";
    stream_on = 1'b1;
    run_cycles(TrafficCycles);
    report("traffic");

    // Second reset in mid-packet, with APB and memory traffic open
    while (beat == 0) begin
      @(negedge clk);
    end
    #0.4 rst_n = 1'b0;
    phase = "in the second reset";
    $display(
        "gate_reset: reset asserted in traffic at %0t, beat %0d of a packet, %0d writes and %0d reads open",
        $time, beat, aw_ids.size() + b_ids.size(), ar_ids.size());
    run_cycles(ResetCycles);
    #0.3 rst_n = 1'b1;
    $display("gate_reset: reset released at %0t", $time);

    // Traffic again from the first cycle after release
    phase = "after the second reset";
    run_cycles(AfterCycles);
    report("traffic after the second reset");

    if (packets_in == 0 || apb_accesses == 0 || aw_count == 0) begin
      $display("FAIL: the traffic did not reach every port");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL gate_reset: %0d unknown outputs", errors);
    end
    $display("PASS gate_reset");
    $finish;
  end

endmodule
