// Ingest input buffer

module mfrb_ingest_skid
  import mfrb_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 ctrl_all_halt,
  input  logic                 ctrl_ing_enable,
  input  logic                 ctrl_ing_commit_hold,
  input  logic [IN_DATA_W-1:0] s_axis_tdata,
  input  logic                 s_axis_tvalid,
  output logic                 s_axis_tready,
  input  logic                 s_axis_tlast,
  output logic                 skid_hdr_valid,
  output logic [IN_DATA_W-1:0] skid_hdr_data,
  output logic                 skid_hdr_last,
  output logic                 skid_hdr_hold,
  input  logic                 hdr_skid_ready,
  output logic                 skid_idle
);

  localparam logic [1:0] COUNT_EMPTY = 2'd0;
  localparam logic [1:0] COUNT_ONE = 2'd1;
  localparam logic [1:0] COUNT_FULL = 2'd2;

  typedef struct packed {
    logic                 last;
    logic [IN_DATA_W-1:0] data;
  } beat_t;

  logic        take;
  logic        pass;
  beat_t       beat_in;
  beat_t       beat_out;
  logic        load_first;
  logic        shift_first;
  logic        load_second;
  logic  [1:0] count_next;
  logic  [1:0] late_next;
  logic        late_enable;
  logic        boundary_next;
  logic        intake_open;
  logic        ready_next;

  logic  [1:0] count_q;
  logic  [1:0] late_q;
  logic        boundary_q;
  logic        ready_q;
  beat_t       first_q;
  beat_t       second_q;

  // Take a beat while the registered ready is high
  assign s_axis_tready = ready_q;
  assign take = s_axis_tvalid && ready_q;
  assign beat_in = '{last: s_axis_tlast, data: s_axis_tdata};

  // Show the oldest beat, or the arriving one when the buffer is empty
  assign beat_out = (count_q == COUNT_EMPTY) ? beat_in : first_q;
  assign skid_hdr_valid = (count_q != COUNT_EMPTY) || take;
  assign skid_hdr_data = beat_out.data;
  assign skid_hdr_last = beat_out.last;
  assign pass = skid_hdr_valid && hdr_skid_ready;
  assign skid_idle = count_q == COUNT_EMPTY;

  // Hold a beat that arrived during the commit hold until the hold ends.
  // A beat taken before the hold started was taken before the access cycle of
  // the COMMIT write, so it goes on and the commit waits for its decision.
  assign skid_hdr_hold = ctrl_ing_commit_hold && ((count_q == COUNT_EMPTY) || late_q[0]);

  // Store the beats that are not passed on
  assign load_first = take && (((count_q == COUNT_EMPTY) && !pass) || ((count_q == COUNT_ONE) && pass));
  assign shift_first = (count_q == COUNT_FULL) && pass;
  assign load_second = take && (count_q == COUNT_ONE) && !pass;
  assign count_next = count_q + 2'(take) - 2'(pass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= COUNT_EMPTY;
    end else if (take || pass) begin
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load_first || shift_first) begin
      first_q <= load_first ? beat_in : second_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_second) begin
      second_q <= beat_in;
    end
  end

  // Mark the beats taken during the hold, and forget the marks when it ends
  assign late_next[0] = ctrl_ing_commit_hold && (load_first || (shift_first ? late_q[1] : late_q[0]));
  assign late_next[1] = ctrl_ing_commit_hold && (load_second || late_q[1]);

  assign late_enable = ctrl_ing_commit_hold || (late_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (late_enable) begin
      late_q <= late_next;
    end
  end

  // Follow the packet boundaries at the port
  assign boundary_next = take ? s_axis_tlast : boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= 1'b1;
    end else if (take) begin
      boundary_q <= s_axis_tlast;
    end
  end

  // Register the ready from the room left and the intake controls.
  // Keep intake shut in the clear cycle, because SEARCH_RESET still reads 1
  // there. The halt falls with the bit, and the ready rises a cycle later.
  assign intake_open = ctrl_ing_enable && !ctrl_all_halt;
  assign ready_next  = (count_next != COUNT_FULL) && (!boundary_next || intake_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

endmodule
