// Memory manager corner cases

module mfrb_mm_corner_tb;

  import mfrb_pkg::*;

  localparam int unsigned RR_CLIENTS = MM_CLIENTS - 1;
  localparam int unsigned BURST_W = 4;
  localparam int unsigned WINDOW_CYCLES = 6144;
  localparam int unsigned QUIET_CYCLES = 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned COUNT_W = $clog2(MM_CLIENTS * 32 + 1);

  logic                                           clk;
  logic                                           rst_n;
  string                                          test_name;
  int unsigned                                    errors;

  // Arbiter under test
  logic        [ MM_CLIENTS-1:0]                  arb_request;
  logic        [ MM_CLIENTS-1:0][    BURST_W-1:0] arb_request_len;
  logic        [ RR_CLIENTS-1:0][MM_WEIGHT_W-1:0] arb_weight;
  logic                                           arb_grant_valid;
  logic        [ MM_CLIENTS-1:0]                  arb_grant;
  logic        [MM_CLIENT_W-1:0]                  arb_grant_client;

  // Write-response tracker under test
  logic                                           done_issue_valid;
  logic        [MM_CLIENT_W-1:0]                  done_issue_client;
  logic                                           done_issue_mark;
  logic        [ MM_CLIENTS-1:0]                  done_issue_ready;
  logic        [   AXI_ID_W-1:0]                  done_bid;
  logic        [            1:0]                  done_bresp;
  logic                                           done_bvalid;
  logic                                           done_bready;
  logic        [ MM_CLIENTS-1:0]                  done_wr_done;
  logic        [ MM_CLIENTS-1:0]                  done_wr_done_err;
  logic        [    COUNT_W-1:0]                  done_outstanding;
  logic                                           done_wr_err;
  logic                                           done_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mfrb_mm_arb #(
    .BURST_W(BURST_W)
  ) u_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (arb_request),
    .request_len (arb_request_len),
    .weight      (arb_weight),
    .enable      (1'b1),
    .grant_valid (arb_grant_valid),
    .grant       (arb_grant),
    .grant_client(arb_grant_client)
  );

  mfrb_mm_wr_done u_wr_done (
    .clk               (clk),
    .rst_n             (rst_n),
    .issue_valid       (done_issue_valid),
    .issue_client      (done_issue_client),
    .issue_mark        (done_issue_mark),
    .issue_ready       (done_issue_ready),
    .m_axi_bid         (done_bid),
    .m_axi_bresp       (done_bresp),
    .m_axi_bvalid      (done_bvalid),
    .m_axi_bready      (done_bready),
    .mm_cli_wr_done    (done_wr_done),
    .mm_cli_wr_done_err(done_wr_done_err),
    .writes_outstanding(done_outstanding),
    .wr_err            (done_wr_err),
    .busy              (done_busy)
  );

  task automatic fail(input string message);
    $display("mm_corner: error at %0t: %s", $time, message);
    errors++;
  endtask

  task automatic reset_pulse(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Expected share of client k in permille, from the weights
  function automatic int unsigned share_permille(
      input int unsigned client, input logic [RR_CLIENTS-1:0][MM_WEIGHT_W-1:0] weights,
      input logic [RR_CLIENTS-1:0] active);
    int unsigned total;
    int unsigned own;
    total = 0;
    own   = 0;
    for (int unsigned k = 0; k < RR_CLIENTS; k++) begin
      int unsigned scaled;
      scaled = (weights[k] == '0) ? 1 : int'(weights[k]);
      if (active[k]) total += scaled;
      if (active[k] && k == client) own = scaled;
    end
    return (total == 0) ? 0 : (own * 1000) / total;
  endfunction

  // Run one window of saturated requests and compare the beat shares
  // Bursts of one length keep every turn exactly at its quantum
  task automatic arb_window(input logic [RR_CLIENTS-1:0][MM_WEIGHT_W-1:0] weights,
                            input logic [RR_CLIENTS-1:0] active, input logic [BURST_W-1:0] length,
                            input string label);
    int unsigned beats [RR_CLIENTS];
    int unsigned total;
    for (int unsigned k = 0; k < RR_CLIENTS; k++) beats[k] = 0;
    total = 0;
    arb_weight = weights;

    // Keep every active round-robin client requesting
    for (int unsigned cycle = 0; cycle < WINDOW_CYCLES; cycle++) begin
      @(negedge clk);
      arb_request = '0;
      for (int unsigned k = 0; k < RR_CLIENTS - 1; k++) begin
        arb_request[k+1] = active[k];
        arb_request_len[k+1] = length;
      end
      #1;
      if (arb_grant_valid) begin
        for (int unsigned k = 0; k < RR_CLIENTS; k++) begin
          if (arb_grant_client == MM_CLIENT_W'(k + 1)) begin
            beats[k] += int'(arb_request_len[k+1]) + 1;
            total += int'(arb_request_len[k+1]) + 1;
          end
        end
      end
    end

    // Allow two of the longest turns of slack on each share
    for (int unsigned k = 0; k < RR_CLIENTS - 1; k++) begin
      int unsigned expected;
      int unsigned measured;
      int unsigned slack;
      expected = share_permille(k, weights, active);
      measured = (total == 0) ? 0 : (beats[k] * 1000) / total;
      slack = (2 * MEM_MAX_BURST * 8 * 1000) / ((total == 0) ? 1 : total);
      $display("mm_corner: %s client %0d: %0d of %0d beats, share %0d permille, expected %0d",
               label, k + 1, beats[k], total, measured, expected);
      if (measured + slack < expected || measured > expected + slack)
        fail($sformatf(
             "%s: client %0d share %0d permille, expected %0d", label, k + 1, measured, expected));
    end
  endtask

  task automatic test_arb_turn();
    logic [RR_CLIENTS-1:0][MM_WEIGHT_W-1:0] weights;

    // Start with equal weights
    arb_request = '0;
    arb_request_len = '0;
    arb_weight = '0;
    reset_pulse(4);
    repeat (4) @(negedge clk);
    weights = '0;
    for (int unsigned k = 0; k < RR_CLIENTS; k++) weights[k] = MM_WEIGHT_W'(1);
    arb_window(weights, RR_CLIENTS'(4'b0111), '0, "equal weights, 1 beat");
    arb_window(weights, RR_CLIENTS'(4'b0111), '1, "equal weights, 16 beats");

    // Weigh the three clients 1:2:4
    weights[0] = MM_WEIGHT_W'(1);
    weights[1] = MM_WEIGHT_W'(2);
    weights[2] = MM_WEIGHT_W'(4);
    arb_window(weights, RR_CLIENTS'(4'b0111), '0, "weights 1:2:4, 1 beat");
    arb_window(weights, RR_CLIENTS'(4'b0111), '1, "weights 1:2:4, 16 beats");

    // Leave the first client out
    arb_window(weights, RR_CLIENTS'(4'b0110), '0, "clients 2 and 3, 1 beat");
    arb_request = '0;
  endtask

  task automatic expect_quiet(input string label);
    for (int unsigned cycle = 0; cycle < QUIET_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (done_wr_err) fail($sformatf("%s: wr_err without a response", label));
      if (done_busy) fail($sformatf("%s: busy without a write", label));
      if (done_wr_done != '0) fail($sformatf("%s: completion without a write", label));
      if (done_outstanding != '0)
        fail($sformatf("%s: %0d writes outstanding", label, done_outstanding));
    end
  endtask

  // One marked write of a client, answered with the given response
  task automatic write_once(input int unsigned client, input logic [1:0] response,
                            output logic seen_done, output logic seen_err, output logic seen_flag);
    seen_done = 1'b0;
    seen_err  = 1'b0;
    seen_flag = 1'b0;
    @(negedge clk);
    done_issue_valid  = 1'b1;
    done_issue_client = MM_CLIENT_W'(client);
    done_issue_mark   = 1'b1;
    @(negedge clk);
    done_issue_valid = 1'b0;
    repeat (3) @(negedge clk);
    done_bvalid = 1'b1;
    done_bid = AXI_ID_W'(client);
    done_bresp = response;
    @(negedge clk);
    done_bvalid = 1'b0;
    for (int unsigned cycle = 0; cycle < 8; cycle++) begin
      @(posedge clk);
      #1;
      seen_done |= done_wr_done[client];
      seen_err |= done_wr_done_err[client];
      seen_flag |= done_wr_err;
    end
  endtask

  task automatic test_wr_done_reset();
    logic seen_done;
    logic seen_err;
    logic seen_flag;

    done_issue_valid = 1'b0;
    done_issue_client = '0;
    done_issue_mark = 1'b0;
    done_bvalid = 1'b0;
    done_bid = '0;
    done_bresp = RESP_OKAY;

    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned client;
      client = 1 + round;

      // Leave a failed response in the response register
      reset_pulse(3);
      expect_quiet($sformatf("round %0d after reset", round));
      write_once(client, RESP_SLVERR, seen_done, seen_err, seen_flag);
      $display("mm_corner: round %0d client %0d error write: done %0b, done_err %0b, wr_err %0b",
               round, client, seen_done, seen_err, seen_flag);
      if (!seen_done || !seen_err || !seen_flag)
        fail($sformatf("round %0d: failed write of client %0d not reported", round, client));
      write_once(client, RESP_OKAY, seen_done, seen_err, seen_flag);
      if (!seen_done || seen_err || seen_flag)
        fail($sformatf("round %0d: good write of client %0d reported wrongly", round, client));
      write_once(client, RESP_SLVERR, seen_done, seen_err, seen_flag);

      // A reset must not replay the held response
      reset_pulse(2 + round);
      expect_quiet($sformatf("round %0d after reset with an error held", round));
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    arb_request = '0;
    arb_request_len = '0;
    arb_weight = '0;
    done_issue_valid = 1'b0;
    done_issue_client = '0;
    done_issue_mark = 1'b0;
    done_bvalid = 1'b0;
    done_bid = '0;
    done_bresp = RESP_OKAY;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("mm_corner: test %s", test_name);

    case (test_name)
      "arb_turn": test_arb_turn();
      "wr_done_reset": test_wr_done_reset();
      default: begin
        $display("FAIL mm_corner_%s: unknown test", test_name);
        $fatal(2);
      end
    endcase

    if (errors != 0) begin
      $display("FAIL mm_corner_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS mm_corner_%s", test_name);
    $finish;
  end

endmodule
