// Ingest packet framing and header checks

module mfrb_ingest_hdr
  import mfrb_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             ctrl_all_clear,
  input  logic                             skid_hdr_valid,
  input  logic       [      IN_DATA_W-1:0] skid_hdr_data,
  input  logic                             skid_hdr_last,
  input  logic                             skid_hdr_hold,
  output logic                             hdr_skid_ready,
  input  logic       [IN_FIFO_LEVEL_W-1:0] fifo_level,
  input  logic                             seq_hdr_idle,
  input  logic                             seq_hdr_open,
  input  logic                             seq_hdr_write,
  output logic                             hdr_seq_valid,
  output logic       [         BEAM_W-1:0] hdr_seq_beam,
  output logic       [          SEQ_W-1:0] hdr_seq_number,
  output logic       [        UFLAG_W-1:0] hdr_seq_flags,
  output logic                             hdr_seq_end,
  output logic                             hdr_seq_end_ok,
  output logic                             hdr_fifo_valid,
  output in_fifo_t                         hdr_fifo_entry,
  output ing_event_t                       hdr_event,
  output logic                             hdr_room_wait,
  output logic                             hdr_idle
);

  localparam int unsigned COUNT_W = (IN_BEATS > 1) ? $clog2(IN_BEATS) : 1;
  localparam logic [COUNT_W-1:0] COUNT_FINAL = COUNT_W'(IN_BEATS - 1);
  localparam logic [IN_FIFO_LEVEL_W-1:0] LEVEL_FULL = IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH);
  localparam logic [IN_FIFO_LEVEL_W-1:0] LEVEL_ALMOST_FULL = IN_FIFO_LEVEL_W'(IN_FIFO_DEPTH - 1);

  typedef enum logic [1:0] {
    PH_HEADER,
    PH_DECIDE,
    PH_DATA,
    PH_DISCARD
  } phase_e;

  // What the registered beat means
  typedef enum logic [2:0] {
    TAG_HEADER,
    TAG_HEADER_SHORT,
    TAG_DATA,
    TAG_END_OK,
    TAG_END_SHORT,
    TAG_END_LONG
  } tag_e;

  logic                    take;
  logic                    count_final;
  logic                    header_room;
  logic                    data_room;
  logic                    header_ready;
  logic                    register_beat;
  tag_e                    tag_next;
  phase_e                  phase_next;
  in_hdr_t                 header;
  logic                    magic_bad;
  logic                    version_bad;
  logic                    beam_bad;
  logic                    channels_bad;
  logic                    header_check;
  logic                    header_bad;
  logic                    beat_end;
  logic                    beat_end_bad;
  logic                    phase_enable;
  logic                    reserved_unused;

  phase_e                  phase_q;
  logic                    write_q;
  logic    [  COUNT_W-1:0] count_q;
  logic                    beat_valid_q;
  tag_e                    beat_tag_q;
  logic                    beat_write_q;
  logic    [IN_DATA_W-1:0] beat_data_q;

  // Decide the ready of each phase
  assign header_room = fifo_level != LEVEL_FULL;
  assign data_room = (fifo_level < LEVEL_ALMOST_FULL) ||
                     ((fifo_level == LEVEL_ALMOST_FULL) && !hdr_fifo_valid);
  assign header_ready = seq_hdr_idle && !skid_hdr_hold && header_room;

  always_comb begin
    case (phase_q)
      PH_HEADER:  hdr_skid_ready = header_ready;
      PH_DATA:    hdr_skid_ready = !write_q || data_room;
      PH_DISCARD: hdr_skid_ready = 1'b1;
      default:    hdr_skid_ready = 1'b0;
    endcase
  end

  assign take = skid_hdr_valid && hdr_skid_ready;
  assign count_final = count_q == COUNT_FINAL;

  // Report a beat held back by a full FIFO
  assign hdr_room_wait = skid_hdr_valid && (((phase_q == PH_HEADER) && !header_room) ||
                                            ((phase_q == PH_DATA) && write_q && !data_room));

  // Report the header outcomes
  always_comb begin
    hdr_event = '0;
    hdr_event.hdr_err = header_check && (magic_bad || version_bad);
    hdr_event.beam_err = header_check && !magic_bad && !version_bad && beam_bad;
    hdr_event.len_err = (header_check && !magic_bad && !version_bad && !beam_bad && channels_bad) ||
                        (beat_valid_q && (beat_tag_q == TAG_HEADER_SHORT)) || beat_end_bad;
  end

  // Step the packet phase
  always_comb begin
    phase_next = phase_q;
    tag_next = TAG_DATA;
    register_beat = 1'b0;
    case (phase_q)
      PH_HEADER: begin
        if (take) begin
          register_beat = 1'b1;
          tag_next = skid_hdr_last ? TAG_HEADER_SHORT : TAG_HEADER;
          phase_next = skid_hdr_last ? PH_HEADER : PH_DECIDE;
        end
      end
      PH_DECIDE: begin
        if (header_check && header_bad) begin
          phase_next = PH_DISCARD;
        end else if (seq_hdr_open) begin
          phase_next = PH_DATA;
        end
      end
      PH_DATA: begin
        if (take) begin
          register_beat = 1'b1;
          if (skid_hdr_last && count_final) begin
            tag_next   = TAG_END_OK;
            phase_next = PH_HEADER;
          end else if (skid_hdr_last) begin
            tag_next   = TAG_END_SHORT;
            phase_next = PH_HEADER;
          end else if (count_final) begin
            tag_next   = TAG_END_LONG;
            phase_next = PH_DISCARD;
          end
        end
      end
      default: begin
        if (take && skid_hdr_last) begin
          phase_next = PH_HEADER;
        end
      end
    endcase
  end

  assign phase_enable = ctrl_all_clear || (phase_next != phase_q) || (take && (phase_q == PH_DATA));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_HEADER;
      write_q <= 1'b0;
      count_q <= '0;
    end else if (phase_enable) begin
      if (ctrl_all_clear) begin
        phase_q <= PH_HEADER;
        write_q <= 1'b0;
        count_q <= '0;
      end else begin
        phase_q <= phase_next;
        if (phase_q == PH_DECIDE) begin
          write_q <= seq_hdr_write;
          count_q <= '0;
        end else if (take) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // Register the beats that carry meaning
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_tag_q   <= TAG_DATA;
      beat_write_q <= 1'b0;
    end else if (register_beat || beat_valid_q) begin
      beat_valid_q <= register_beat && !ctrl_all_clear;
      beat_tag_q   <= tag_next;
      beat_write_q <= write_q && (phase_q == PH_DATA);
    end
  end

  always_ff @(posedge clk) begin
    if (register_beat) begin
      beat_data_q <= skid_hdr_data;
    end
  end

  // Check the header in the order of the specification
  assign header = in_hdr_t'(beat_data_q);
  assign header_check = beat_valid_q && (beat_tag_q == TAG_HEADER);
  assign magic_bad = header.magic != HDR_MAGIC;
  assign version_bad = header.version != HDR_VERSION;
  assign beam_bad = 32'(header.beam) >= NUM_BEAMS;
  assign channels_bad = 32'(header.num_channels) != NUM_CHANNELS;
  assign reserved_unused = ^header.reserved;
  assign header_bad = magic_bad || version_bad || beam_bad || channels_bad;

  assign hdr_seq_valid = header_check && !header_bad;
  assign hdr_seq_beam = header.beam[BEAM_W-1:0];
  assign hdr_seq_number = header.seq;
  assign hdr_seq_flags = header.flags;

  // Write data beats and report the packet end
  assign beat_end = beat_valid_q && ((beat_tag_q == TAG_END_OK) || (beat_tag_q == TAG_END_SHORT) ||
                                     (beat_tag_q == TAG_END_LONG));
  assign beat_end_bad = beat_end && (beat_tag_q != TAG_END_OK);
  assign hdr_seq_end = beat_end;
  assign hdr_seq_end_ok = !beat_end_bad;

  assign hdr_fifo_valid = beat_valid_q && beat_write_q &&
                          ((beat_tag_q == TAG_DATA) || (beat_tag_q == TAG_END_OK));
  assign hdr_fifo_entry = '{is_desc: 1'b0, last: beat_tag_q == TAG_END_OK, data: beat_data_q};

  assign hdr_idle = (phase_q == PH_HEADER) && !beat_valid_q;

endmodule
