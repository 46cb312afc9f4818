// Working cluster table

module mfrb_cluster_table
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                                                  clk,
  input  logic                                                  rst_n,
  input  clu_op_e                                               op,
  input  logic       [CLUSTER_ENTRIES-1:0]                      op_target,
  input  logic       [CLUSTER_ENTRIES-1:0]                      op_source,
  input  logic       [CLUSTER_ENTRIES-1:0]                      op_place,
  input  clu_item_t                                             op_item,
  input  clu_rel_t   [CLUSTER_ENTRIES-1:0]                      op_rel,
  input  clu_entry_t                                            op_fold_entry,
  input  logic                                                  op_fold_first,
  input  logic                                                  op_fold_last,
  input  logic                                                  op_fold_peak,
  input  logic       [CLUSTER_ENTRIES-1:0]                      op_close,
  input  logic       [CLUSTER_ENTRIES-1:0]                      op_window,
  input  clu_word_t                                             load_word,
  input  logic       [CLUSTER_ENTRIES-1:0]                      load_valid,
  output clu_entry_t [CLUSTER_ENTRIES-1:0]                      table_entry,
  output logic       [CLUSTER_ENTRIES-1:0]                      table_valid,
  output logic       [CLUSTER_ENTRIES-1:0]                      table_better,
  output logic       [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] table_earlier
);

  localparam logic [MEMBERS_W-1:0] MEMBERS_MAX = '1;

  clu_entry_t                                            point;
  logic       [CLUSTER_ENTRIES-1:0]                      better;
  logic       [CLUSTER_ENTRIES-1:0]                      peak_moved;
  logic                                                  fold_op;
  logic                                                  fold_peak;
  logic       [CLUSTER_ENTRIES-1:0]                      fold_row;
  logic       [CLUSTER_ENTRIES-1:0]                      fold_column;
  logic                                                  fields_unused;

  clu_entry_t [CLUSTER_ENTRIES-1:0]                      entry_q;
  logic       [CLUSTER_ENTRIES-1:0]                      valid_q;
  logic       [CLUSTER_ENTRIES-1:0][CLUSTER_ENTRIES-1:0] earlier_q;

  // Add with saturation
  function automatic logic [MEMBERS_W-1:0] add_members(logic [MEMBERS_W-1:0] a,
                                                       logic [MEMBERS_W-1:0] b);
    logic [MEMBERS_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MEMBERS_W] ? MEMBERS_MAX : sum[MEMBERS_W-1:0];
  endfunction

  // Link bounds and the state bits of a folded entry are not needed here
  assign fields_unused = (^op_item) ^ op_fold_entry.closed ^ op_fold_entry.window;

  // Build a cluster of the detection alone
  always_comb begin
    point = '0;
    point.first = op_item.det.time_seq;
    point.last = op_item.det.time_seq;
    point.peak_time = op_item.det.time_seq;
    point.peak_dm = op_item.det.dm;
    point.peak_width = op_item.det.width;
    point.peak_snr = op_item.det.snr;
    point.peak_trig = op_item.trig;
    point.dm_min = op_item.det.dm;
    point.dm_max = op_item.det.dm;
    point.x_min = op_item.x;
    point.x_max = op_item.x;
    point.members = MEMBERS_W'(1);
    point.passes = NUM_PASSES'(1) << op_item.det.pass;
  end

  // Decide where the detection beats the peak
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_better
    assign better[index] = (op_item.det.snr > entry_q[index].peak_snr) ||
        ((op_item.det.snr == entry_q[index].peak_snr) &&
         (op_rel[index].lt_peak ||
          (op_rel[index].eq_peak && (op_item.det.dm < entry_q[index].peak_dm))));
  end

  // Keep the placement apart from the operation, because it is decided late
  // in the cycle and must only drive the write enables of its own entry
  assign fold_op = op == OP_FOLD;
  assign fold_peak = fold_op && op_fold_peak;
  assign peak_moved = (op_place & (~valid_q | better)) | (fold_peak ? op_target : '0);

  // Pick the order row and column of the folded entry
  always_comb begin
    fold_row = '0;
    fold_column = '0;
    for (int unsigned index = 0; index < CLUSTER_ENTRIES; index++) begin
      if (op_source[index]) begin
        fold_row = earlier_q[index];
        for (int unsigned other = 0; other < CLUSTER_ENTRIES; other++) begin
          fold_column[other] = earlier_q[other][index];
        end
      end
    end
  end

  // Update each entry
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_entry
    clu_entry_t merged;
    clu_entry_t entry_next;
    logic       entry_write;
    logic       valid_next;
    logic       valid_write;

    // Merge the detection or another entry into this one
    always_comb begin
      merged = entry_q[index];
      if (fold_op) begin
        if (op_fold_first) begin
          merged.first = op_fold_entry.first;
        end
        if (op_fold_last) begin
          merged.last = op_fold_entry.last;
        end
        if (op_fold_peak) begin
          merged.peak_time = op_fold_entry.peak_time;
          merged.peak_dm = op_fold_entry.peak_dm;
          merged.peak_width = op_fold_entry.peak_width;
          merged.peak_snr = op_fold_entry.peak_snr;
          merged.peak_trig = op_fold_entry.peak_trig;
        end
        if (op_fold_entry.dm_min < merged.dm_min) begin
          merged.dm_min = op_fold_entry.dm_min;
        end
        if (op_fold_entry.dm_max > merged.dm_max) begin
          merged.dm_max = op_fold_entry.dm_max;
        end
        if (op_fold_entry.x_min < merged.x_min) begin
          merged.x_min = op_fold_entry.x_min;
        end
        if (op_fold_entry.x_max > merged.x_max) begin
          merged.x_max = op_fold_entry.x_max;
        end
        merged.triggered = merged.triggered || op_fold_entry.triggered;
        merged.members = add_members(merged.members, op_fold_entry.members);
        merged.passes = merged.passes | op_fold_entry.passes;
      end else begin
        if (op_rel[index].lt_first) begin
          merged.first = point.first;
        end
        if (op_rel[index].gt_last) begin
          merged.last = point.last;
        end
        if (better[index]) begin
          merged.peak_time = point.peak_time;
          merged.peak_dm = point.peak_dm;
          merged.peak_width = point.peak_width;
          merged.peak_snr = point.peak_snr;
          merged.peak_trig = point.peak_trig;
        end
        if (point.dm_min < merged.dm_min) begin
          merged.dm_min = point.dm_min;
        end
        if (point.dm_max > merged.dm_max) begin
          merged.dm_max = point.dm_max;
        end
        if (point.x_min < merged.x_min) begin
          merged.x_min = point.x_min;
        end
        if (point.x_max > merged.x_max) begin
          merged.x_max = point.x_max;
        end
        merged.members = add_members(merged.members, MEMBERS_W'(1));
        merged.passes  = merged.passes | point.passes;
      end
    end

    // Choose the next entry value
    always_comb begin
      entry_next  = entry_q[index];
      entry_write = 1'b0;
      case (op)
        OP_NONE: begin
          entry_next  = valid_q[index] ? merged : point;
          entry_write = op_place[index];
        end
        OP_LOAD: begin
          entry_next  = load_word.entry;
          entry_write = op_target[index];
        end
        OP_FOLD: begin
          entry_next  = merged;
          entry_write = op_target[index];
        end
        OP_CLOSE: begin
          entry_next.closed = entry_q[index].closed || op_close[index];
          entry_next.window = entry_q[index].window || op_window[index];
          entry_write = op_close[index];
        end
        OP_TRIGGERED: begin
          entry_next.triggered = 1'b1;
          entry_write = op_target[index];
        end
        default: begin
          entry_next  = entry_q[index];
          entry_write = 1'b0;
        end
      endcase
    end

    always_ff @(posedge clk) begin
      if (entry_write) begin
        entry_q[index] <= entry_next;
      end
    end

    // Track the entries in use
    always_comb begin
      valid_next  = valid_q[index];
      valid_write = 1'b0;
      case (op)
        OP_LOAD: begin
          valid_next  = load_valid[index];
          valid_write = op_target[index];
        end
        OP_NONE: begin
          valid_next  = 1'b1;
          valid_write = op_place[index];
        end
        OP_FOLD, OP_FREE: begin
          valid_next  = 1'b0;
          valid_write = op_source[index];
        end
        OP_CLEAR: begin
          valid_next  = 1'b0;
          valid_write = 1'b1;
        end
        default: begin
          valid_next  = valid_q[index];
          valid_write = 1'b0;
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[index] <= 1'b0;
      end else if (valid_write) begin
        valid_q[index] <= valid_next;
      end
    end

    // Keep the peak time order, row index before column index
    for (genvar other = 0; other < CLUSTER_ENTRIES; other++) begin : g_order
      logic order_write;
      logic order_next;

      assign order_write = ((op == OP_LOAD) && op_target[index]) || peak_moved[index] ||
          peak_moved[other];

      always_comb begin
        if (op == OP_LOAD) begin
          order_next = load_word.earlier[other];
        end else if (other == index) begin
          order_next = 1'b0;
        end else if (peak_moved[index]) begin
          order_next = fold_op ? fold_row[other] : op_rel[other].lt_peak;
        end else begin
          order_next = fold_op ? fold_column[index] :
              !op_rel[index].lt_peak && !op_rel[index].eq_peak;
        end
      end

      always_ff @(posedge clk) begin
        if (order_write) begin
          earlier_q[index][other] <= order_next;
        end
      end
    end
  end

  assign table_entry   = entry_q;
  assign table_valid   = valid_q;
  assign table_better  = better;
  assign table_earlier = earlier_q;

endmodule
