// Working cluster table

module mfrb_cluster_table
  import mfrb_pkg::*;
  import mfrb_cluster_pkg::*;
(
  input  logic                                                  clk,
  input  logic                                                  rst_n,
  input  clu_step_t  [ CLUSTER_GROUPS-1:0]                      op_step,
  input  logic                                                  op_clear,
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
  clu_entry_t                                            source;
  logic                                                  source_fold;
  logic       [CLUSTER_ENTRIES-1:0]                      better;
  logic       [CLUSTER_ENTRIES-1:0]                      peak_moved;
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
  assign fields_unused = (^op_item) ^ source.closed ^ source.window;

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

  // Take the fields to merge from the folded entry or the detection. One
  // shared select keeps the fold flag off the entries' own multiplexers.
  assign source_fold = op_step[0].merge_apply;

  assign source = source_fold ? op_fold_entry : point;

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

  // Mark the entries whose peak this write replaces. The placement is
  // decided late in the cycle, so it drives only the enables of its own entry.
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_peak
    assign peak_moved[index] = (op_place[index] && (!valid_q[index] || better[index])) ||
        (op_step[index/CLUSTER_GROUP].merge_apply && op_fold_peak && op_target[index]);
  end

  // Update each entry
  for (genvar index = 0; index < CLUSTER_ENTRIES; index++) begin : g_entry
    logic       load_step;
    logic       fold_step;
    logic       trigger_step;
    clu_entry_t merged;
    clu_entry_t entry_next;
    logic       take_first;
    logic       take_last;
    logic       take_peak;
    logic       fields_write;
    logic       trigger_write;
    logic       valid_next;
    logic       valid_write;

    // Use the step copy of this entry's group
    assign load_step = op_step[index/CLUSTER_GROUP].start_load;
    assign fold_step = op_step[index/CLUSTER_GROUP].merge_apply;
    assign trigger_step = op_step[index/CLUSTER_GROUP].trigger ||
        op_step[index/CLUSTER_GROUP].evict_trigger;

    // Merge the detection or another entry into this one
    always_comb begin
      take_first = fold_step ? op_fold_first : op_rel[index].lt_first;
      take_last  = fold_step ? op_fold_last : op_rel[index].gt_last;
      take_peak  = fold_step ? op_fold_peak : better[index];

      merged = entry_q[index];
      if (take_first) begin
        merged.first = source.first;
      end
      if (take_last) begin
        merged.last = source.last;
      end
      if (take_peak) begin
        merged.peak_time = source.peak_time;
        merged.peak_dm = source.peak_dm;
        merged.peak_width = source.peak_width;
        merged.peak_snr = source.peak_snr;
        merged.peak_trig = source.peak_trig;
      end
      if (source.dm_min < merged.dm_min) begin
        merged.dm_min = source.dm_min;
      end
      if (source.dm_max > merged.dm_max) begin
        merged.dm_max = source.dm_max;
      end
      if (source.x_min < merged.x_min) begin
        merged.x_min = source.x_min;
      end
      if (source.x_max > merged.x_max) begin
        merged.x_max = source.x_max;
      end
      merged.triggered = merged.triggered || source.triggered;
      merged.members = add_members(merged.members, source.members);
      merged.passes = merged.passes | source.passes;
    end

    // Choose the next entry value
    always_comb begin
      if (load_step) begin
        entry_next = load_word.entry;
      end else if (valid_q[index] || fold_step) begin
        entry_next = merged;
      end else begin
        entry_next = point;
      end
    end

    // Write the fields on a placement, load or fold, and the state bits also
    // on a close or trigger
    assign fields_write = op_place[index] ||
        ((load_step || fold_step) && op_target[index]);
    assign trigger_write = trigger_step && op_target[index];

    always_ff @(posedge clk) begin
      if (fields_write) begin
        entry_q[index] <= entry_next;
      end
      if (op_close[index]) begin
        entry_q[index].closed <= 1'b1;
        entry_q[index].window <= entry_q[index].window || op_window[index];
      end
      if (trigger_write) begin
        entry_q[index].triggered <= 1'b1;
      end
    end

    // Track the entries in use
    assign valid_write = op_clear || op_place[index] || op_source[index] ||
        (load_step && op_target[index]);
    assign valid_next = !op_clear &&
        (op_place[index] || (load_step && load_valid[index]));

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

      assign order_write = (load_step && op_target[index]) || peak_moved[index] ||
          peak_moved[other];

      always_comb begin
        if (load_step) begin
          order_next = load_word.earlier[other];
        end else if (other == index) begin
          order_next = 1'b0;
        end else if (peak_moved[index]) begin
          order_next = fold_step ? fold_row[other] : op_rel[other].lt_peak;
        end else begin
          order_next = fold_step ? fold_column[index] :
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
