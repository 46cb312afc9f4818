// Memory manager checker

module mfrb_mm_chk
  import mfrb_pkg::*;
(
  input logic                                          clk,
  input logic                                          rst_n,
  input logic        [MM_CLIENTS-1:0]                  cli_mm_rd_valid,
  input mm_rd_req_t  [MM_CLIENTS-1:0]                  cli_mm_rd_req,
  input logic        [MM_CLIENTS-1:0]                  mm_cli_rd_ready,
  input logic        [MM_CLIENTS-1:0]                  mm_cli_rd_valid,
  input mm_rd_data_t [MM_CLIENTS-1:0]                  mm_cli_rd_data,
  input logic        [MM_CLIENTS-1:0]                  cli_mm_wr_valid,
  input mm_wr_beat_t [MM_CLIENTS-1:0]                  cli_mm_wr_beat,
  input logic                                          rw_mm_wr_fill,
  input logic        [MM_CLIENTS-1:0]                  mm_cli_wr_ready,
  input logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done,
  input logic        [MM_CLIENTS-1:0]                  mm_cli_wr_done_err,
  input logic        [MM_CLIENTS-2:0][MM_WEIGHT_W-1:0] ctrl_mm_weight,
  input logic                                          ctrl_all_halt,
  input mm_status_t                                    mm_ctrl_status,
  input logic                                          mm_ctrl_rd_err,
  input logic                                          mm_ctrl_wr_err,
  input logic        [  AXI_ID_W-1:0]                  m_axi_awid,
  input logic        [AXI_ADDR_W-1:0]                  m_axi_awaddr,
  input logic        [ AXI_LEN_W-1:0]                  m_axi_awlen,
  input logic        [           2:0]                  m_axi_awsize,
  input logic        [           1:0]                  m_axi_awburst,
  input logic                                          m_axi_awvalid,
  input logic                                          m_axi_awready,
  input logic        [AXI_DATA_W-1:0]                  m_axi_wdata,
  input logic        [AXI_STRB_W-1:0]                  m_axi_wstrb,
  input logic                                          m_axi_wlast,
  input logic                                          m_axi_wvalid,
  input logic                                          m_axi_wready,
  input logic        [  AXI_ID_W-1:0]                  m_axi_bid,
  input logic        [           1:0]                  m_axi_bresp,
  input logic                                          m_axi_bvalid,
  input logic                                          m_axi_bready,
  input logic        [  AXI_ID_W-1:0]                  m_axi_arid,
  input logic        [AXI_ADDR_W-1:0]                  m_axi_araddr,
  input logic        [ AXI_LEN_W-1:0]                  m_axi_arlen,
  input logic        [           2:0]                  m_axi_arsize,
  input logic        [           1:0]                  m_axi_arburst,
  input logic                                          m_axi_arvalid,
  input logic                                          m_axi_arready,
  input logic        [  AXI_ID_W-1:0]                  m_axi_rid,
  input logic        [AXI_DATA_W-1:0]                  m_axi_rdata,
  input logic        [           1:0]                  m_axi_rresp,
  input logic                                          m_axi_rlast,
  input logic                                          m_axi_rvalid,
  input logic                                          m_axi_rready
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OFFSET_W = $clog2(MEM_PAGE_BEATS);
  localparam logic [2:0] AXI_SIZE = 3'(MEM_BEAT_SHIFT);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_LEN_W-1:0] MAX_LEN = AXI_LEN_W'(MEM_MAX_BURST - 1);

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  // Quiet port in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
                   && !m_axi_rready && !m_axi_bready && (mm_cli_rd_valid == '0)
                   && (mm_cli_wr_done == '0));

  // Hold valid and payload until ready
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
                   && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
                   && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
                   && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Send the beats of a burst back to back, because its data is in the buffer
  a_w_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid);

  // Burst shape, at most 16 beats inside one 4 KiB page
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> (m_axi_arlen <= MAX_LEN) && (m_axi_arsize == AXI_SIZE)
                   && (m_axi_arburst == AXI_BURST_INCR) && (m_axi_araddr[MEM_BEAT_SHIFT-1:0] == '0)
                   && ({1'b0, m_axi_araddr[MEM_BEAT_SHIFT+:OFFSET_W]} + (OFFSET_W + 1)'(m_axi_arlen)
                       < (OFFSET_W + 1)'(MEM_PAGE_BEATS)));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> (m_axi_awlen <= MAX_LEN) && (m_axi_awsize == AXI_SIZE)
                   && (m_axi_awburst == AXI_BURST_INCR) && (m_axi_awaddr[MEM_BEAT_SHIFT-1:0] == '0)
                   && ({1'b0, m_axi_awaddr[MEM_BEAT_SHIFT+:OFFSET_W]} + (OFFSET_W + 1)'(m_axi_awlen)
                       < (OFFSET_W + 1)'(MEM_PAGE_BEATS))
                   && (m_axi_awid < AXI_ID_W'(MM_CLIENTS)));

  // Idle means nothing on the bus or outstanding
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mm_ctrl_status.idle |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
                   && (mm_ctrl_status.reads_outstanding == '0)
                   && (mm_ctrl_status.writes_outstanding == '0));

  a_status_reads :
  assert property (@(posedge clk) disable iff (!rst_n) mm_ctrl_status.reads_outstanding <= $bits(
      mm_ctrl_status.reads_outstanding
  )'(MEM_MAX_READS));

  a_done_err :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (mm_cli_wr_done_err & ~mm_cli_wr_done) == '0);

  // Read IDs on the bus
  logic        [NUM_IDS-1:0] read_open;
  int unsigned               reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open  = '0;
      reads_open = 0;
    end else begin
      if (r_take) begin
        a_r_known :
        assert (read_open[m_axi_rid])
        else $error("read data for ID %0d with no read open", m_axi_rid);
      end
      if (r_take && m_axi_rlast && read_open[m_axi_rid]) begin
        read_open[m_axi_rid] = 1'b0;
        reads_open--;
      end
      if (ar_take) begin
        a_arid_free :
        assert (!read_open[m_axi_arid])
        else $error("arid %0d reused while its read is open", m_axi_arid);
        read_open[m_axi_arid] = 1'b1;
        reads_open++;
        a_read_limit :
        assert (reads_open <= MEM_MAX_READS)
        else $error("%0d reads open", reads_open);
      end
    end
  end

  // Write data behind its address, wlast on the last beat
  int unsigned aw_lens  [$];
  int unsigned aws_sent;
  int unsigned w_bursts;
  int unsigned w_beat;

  always @(posedge clk or negedge rst_n) begin
    int unsigned len;
    if (!rst_n) begin
      aw_lens.delete();
      aws_sent = 0;
      w_bursts = 0;
      w_beat   = 0;
    end else begin
      if (aw_take) begin
        aw_lens.push_back(int'(m_axi_awlen));
        aws_sent++;
      end
      if (w_take) begin
        a_w_after_aw :
        assert (aws_sent > w_bursts)
        else $error("write data beat %0d of burst %0d ahead of its address", w_beat, w_bursts);
        if (aw_lens.size() != 0) begin
          len = aw_lens[0];
          a_wlast :
          assert (m_axi_wlast == (w_beat == len))
          else $error("wlast %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat, len + 1);
        end
        if (m_axi_wlast) begin
          if (aw_lens.size() != 0) begin
            void'(aw_lens.pop_front());
          end
          w_bursts++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
  end

  // Client read beats follow the requests, last on each request's last beat
  int unsigned rd_lens[MM_CLIENTS] [$];
  int unsigned rd_beat[MM_CLIENTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MM_CLIENTS; c++) begin
        rd_lens[c].delete();
        rd_beat[c] = 0;
      end
    end else begin
      for (int c = 0; c < MM_CLIENTS; c++) begin
        if (mm_cli_rd_valid[c]) begin
          a_rd_requested :
          assert (rd_lens[c].size() != 0)
          else $error("client %0d read data with no request open", c);
          if (rd_lens[c].size() != 0) begin
            a_rd_last :
            assert (mm_cli_rd_data[c].last == (rd_beat[c] == rd_lens[c][0]))
            else
              $error(
                  "client %0d last %0d on beat %0d of %0d",
                  c,
                  mm_cli_rd_data[c].last,
                  rd_beat[c],
                  rd_lens[c][0] + 1
              );
            if (rd_beat[c] == rd_lens[c][0]) begin
              void'(rd_lens[c].pop_front());
              rd_beat[c] = 0;
            end else begin
              rd_beat[c]++;
            end
          end
        end
        if (cli_mm_rd_valid[c] && mm_cli_rd_ready[c]) begin
          rd_lens[c].push_back(int'(cli_mm_rd_req[c].len));
        end
      end
    end
  end

  // Write completions follow the responses of every earlier beat
  int unsigned wr_beats[MM_CLIENTS];
  int unsigned wr_marks[MM_CLIENTS][$];
  int unsigned aw_client_lens[MM_CLIENTS][$];
  int unsigned wr_acked[MM_CLIENTS];
  logic [MM_CLIENT_W-1:0] b_client;
  logic [MM_CLIENT_W-1:0] aw_client;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MM_CLIENTS; c++) begin
        wr_beats[c] = 0;
        wr_marks[c].delete();
        aw_client_lens[c].delete();
        wr_acked[c] = 0;
      end
    end else begin
      for (int c = 0; c < MM_CLIENTS; c++) begin
        if (mm_cli_wr_done[c]) begin
          a_done_marked :
          assert (wr_marks[c].size() != 0)
          else $error("client %0d write done with no marked beat open", c);
          if (wr_marks[c].size() != 0) begin
            a_done_acked :
            assert (wr_acked[c] >= wr_marks[c][0])
            else
              $error(
                  "client %0d write done with %0d of %0d beats answered",
                  c,
                  wr_acked[c],
                  wr_marks[c][0]
              );
            void'(wr_marks[c].pop_front());
          end
        end
      end
      if (b_take && (m_axi_bid < AXI_ID_W'(MM_CLIENTS))) begin
        b_client = MM_CLIENT_W'(m_axi_bid);
        a_b_known :
        assert (aw_client_lens[b_client].size() != 0)
        else $error("write response for ID %0d with no burst open", m_axi_bid);
        if (aw_client_lens[b_client].size() != 0) begin
          wr_acked[b_client] += aw_client_lens[b_client].pop_front() + 1;
        end
      end
      if (aw_take && (m_axi_awid < AXI_ID_W'(MM_CLIENTS))) begin
        aw_client = MM_CLIENT_W'(m_axi_awid);
        aw_client_lens[aw_client].push_back(int'(m_axi_awlen));
      end
      for (int c = 0; c < MM_CLIENTS; c++) begin
        if (cli_mm_wr_valid[c] && mm_cli_wr_ready[c]) begin
          wr_beats[c]++;
          if (cli_mm_wr_beat[c].mark) begin
            wr_marks[c].push_back(wr_beats[c]);
          end
        end
      end
    end
  end

  // Cover a cut-out burst issued while a gap fill waits
  c_cutout_over_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awready && (m_axi_awid == AXI_ID_W'(MM_CUTOUT)) &&
    cli_mm_wr_valid[MM_RING_WRITER] && rw_mm_wr_fill);

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_mm_weight, mm_ctrl_rd_err, mm_ctrl_wr_err, m_axi_wdata,
                           m_axi_wstrb, m_axi_bresp, m_axi_rdata, m_axi_rresp};

endmodule
