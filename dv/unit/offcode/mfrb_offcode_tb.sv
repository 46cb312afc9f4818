// Companded code testbench

module mfrb_offcode_tb;
  import mfrb_pkg::*;
  import mfrb_fdmt_off_pkg::SCALE_W;
  import mfrb_trial_pkg::SNR_W;
  import mfrb_trial_pkg::code_magnitude;
  import mfrb_trial_pkg::code_encode_magnitude;
  import mfrb_trial_pkg::code_decode;

  localparam int unsigned WORDS = 64;
  localparam int unsigned NUM_WORDS = 1 << FDMT_WORD_W;
  localparam int unsigned NUM_SCALES = 1 << SCALE_W;
  localparam int unsigned CHUNKS = NUM_WORDS / WORDS;
  localparam int unsigned RING_ENTRIES = NUM_SCALES * NUM_WORDS;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned MAX_REPORTS = 10;

  typedef struct {
    int unsigned scale;
    int unsigned chunk;
  } beat_t;

  logic                                       clk;
  logic                                       rst_n;
  logic                                       clear;
  logic                                       in_valid;
  logic        [SCALE_W-1:0]                  in_scale;
  logic        [  WORDS-1:0][FDMT_WORD_W-1:0] in_word;
  logic                                       out_valid;
  logic        [  WORDS-1:0][            7:0] out_code;

  logic        [        8:0]                  ring_expect     [RING_ENTRIES];
  logic        [       23:0]                  plane_expect    [   NUM_WORDS];
  beat_t                                      sent            [           $];
  string                                      mode;
  string                                      folder;
  int unsigned                                seed;
  int unsigned                                errors;
  int unsigned                                tie_errors;
  int unsigned                                checked;
  int unsigned                                ties_checked;
  int unsigned                                largest_checked;
  int unsigned                                beats_out;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ring encoder under test, at the width of the engine's lanes
  mfrb_fdmt_off_code #(
    .WORDS(WORDS)
  ) u_code (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_scale (in_scale),
    .in_word  (in_word),
    .out_valid(out_valid),
    .out_code (out_code)
  );

  // Note one mismatch, the first few in full
  function automatic void report(string what, int unsigned scale, int signed word, int unsigned got,
                                 int unsigned want, bit tie);
    errors++;
    if (tie) tie_errors++;
    if (errors <= MAX_REPORTS) begin
      $display("offcode: %s scale %0d word %0d gives 0x%02h, expected 0x%02h%s", what, scale, word,
               got, want, tie ? " (a tie)" : "");
    end
  endfunction

  // Compare every output beat with the expectation of the beat sent
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      beat_t beat;
      if (sent.size() == 0) begin
        $display("offcode: output beat without an input beat");
        errors++;
      end else begin
        beat = sent.pop_front();
        beats_out++;
        if (beats_out % 1024 == 0) $display("offcode: %0d beats checked", beats_out);
        for (int w = 0; w < WORDS; w++) begin
          int unsigned pattern;
          logic [8:0] expect_entry;
          pattern = beat.chunk * WORDS + w;
          expect_entry = ring_expect[beat.scale*NUM_WORDS+pattern];
          checked++;
          if (expect_entry[8]) ties_checked++;
          if (out_code[w][6:0] == 7'h7F) largest_checked++;
          if (out_code[w] != expect_entry[7:0]) begin
            report("ring", beat.scale, int'($signed(16'(pattern))), 32'(out_code[w]),
                   32'(expect_entry[7:0]), expect_entry[8]);
          end
        end
      end
    end
  end

  // Plane code of every word, straight through the package functions
  task automatic check_plane();
    for (int unsigned pattern = 0; pattern < NUM_WORDS; pattern++) begin
      logic signed [SNR_W-1:0] word;
      logic [7:0] code;
      logic [11:0] value;
      logic [20:0] expect_entry;

      word = SNR_W'(pattern);
      code = code_encode_magnitude(word[SNR_W-1], code_magnitude(word));
      value = code_decode(code);
      expect_entry = plane_expect[pattern][20:0];
      checked++;
      if (expect_entry[20]) ties_checked++;
      if (code[6:0] == 7'h7F) largest_checked++;
      if (code != expect_entry[7:0]) begin
        report("plane code", 0, int'(word), 32'(code), 32'(expect_entry[7:0]), expect_entry[20]);
      end else if (value != expect_entry[19:8]) begin
        report("plane value", 0, int'(word), 32'(value), 32'(expect_entry[19:8]), expect_entry[20]);
      end
    end
  endtask

  // Drive every word at every scale, the scale changing from beat to beat
  task automatic drive_ring();
    int unsigned order[$];
    int unsigned cleared;

    for (int unsigned index = 0; index < NUM_SCALES * CHUNKS; index++) order.push_back(index);
    order.shuffle();
    cleared = 0;
    while (order.size() > 0) begin
      beat_t beat;
      beat.scale = order[0] % NUM_SCALES;
      beat.chunk = order[0] / NUM_SCALES;
      void'(order.pop_front());

      // Leave a bubble now and then, so the stages also hold and drain
      while ($urandom_range(
          0, 7
      ) == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_scale <= SCALE_W'(beat.scale);
      for (int w = 0; w < WORDS; w++) in_word[w] <= FDMT_WORD_W'(beat.chunk * WORDS + w);
      sent.push_back(beat);
      @(posedge clk);

      // Clear the stages now and then, and send their beats again later
      if ($urandom_range(0, 255) == 0) begin
        in_valid <= 1'b0;
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        @(negedge clk);
        while (sent.size() > 0) begin
          beat = sent.pop_front();
          order.push_back(beat.chunk * NUM_SCALES + beat.scale);
          cleared++;
        end
      end
    end
    in_valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
    $display("offcode: %0d beats dropped by a clear and sent again", cleared);
    if (cleared == 0) begin
      $display("offcode: no clear fell on a beat in flight");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", mode)) mode = "ring";
    if (!$value$plusargs("expect=%s", folder)) folder = "build/offcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    tie_errors = 0;
    checked = 0;
    ties_checked = 0;
    largest_checked = 0;
    beats_out = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_scale = '0;
    in_word = '0;

    $readmemh({folder, "/ring.hex"}, ring_expect);
    $readmemh({folder, "/plane.hex"}, plane_expect);
    if ($isunknown(ring_expect[RING_ENTRIES-1]) || $isunknown(plane_expect[NUM_WORDS-1])) begin
      $display("offcode: FAIL, the expectation files in %s are missing or short", folder);
      $finish;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (mode)
      "ring": begin
        $display("offcode: ring code, %0d words at %0d code scales", NUM_WORDS, NUM_SCALES);
        drive_ring();
        if (beats_out != NUM_SCALES * CHUNKS || sent.size() != 0) begin
          $display("offcode: %0d beats came out of %0d", beats_out, NUM_SCALES * CHUNKS);
          errors++;
        end
      end
      "plane": begin
        $display("offcode: plane code, %0d words", NUM_WORDS);
        check_plane();
      end
      default: begin
        $display("offcode: FAIL, no test %s", mode);
        $finish;
      end
    endcase

    $display("offcode: %0d words checked, %0d of them ties and %0d at the largest code", checked,
             ties_checked, largest_checked);
    if (ties_checked == 0 || largest_checked == 0) begin
      $display("offcode: the run reached no tie or not the largest code");
      errors++;
    end
    if (errors == 0) begin
      $display("offcode: PASS %s", mode);
    end else begin
      $display("offcode: FAIL %s, %0d mismatches, %0d of them on ties", mode, errors, tie_errors);
    end
    $finish;
  end

endmodule
