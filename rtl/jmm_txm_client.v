// Transmit client reader with length counters, padding and drain
module jmm_txm_client (
    input wire clk,
    input wire rst_n,

    // CLIENT STREAM
    input  wire [63:0] tas_tdata,
    input  wire [ 7:0] tas_tkeep,
    input  wire        tas_tvalid,
    input  wire        tas_tlast,
    input  wire [31:0] tas_tuser,
    input  wire        tas_gap,  // gap at the class port before this beat
    output wire        txm_tready,
    input  wire        accept_enable,

    // FRAME AT THE HEAD
    output wire        head_valid,
    output wire [13:0] head_len,
    output wire        head_tsreq,
    output wire [15:0] head_tag,
    output wire        frame_waiting,
    output wire        first_offer,

    // CONTROL FROM THE DECISION
    input wire        frame_start,
    input wire        frame_over,
    input wire [13:0] limit_len,
    input wire        word_pull,
    input wire        frame_abort,
    input wire        frame_drop,
    input wire        link_down,

    // NEXT WORD OF THE OPEN FRAME
    output wire        word_valid,
    output wire [63:0] word_data,
    output wire        word_last,
    output wire        word_limit,
    output wire [ 3:0] word_count,
    output wire        word_gap,
    output wire        word_bad,
    output wire        rem_le16,
    output wire        rem_cut,

    output reg drop_event
);

  // The shared include files hold constants for every unit.
  // verilator lint_off UNUSEDPARAM
  `include "jmm_defs.vh"
  `include "jmm_clause99.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer BEAT_W = 1 + JMM_EG_TUSER_W + 1 + JMM_KEEP_W + JMM_DATA_W;
  localparam [JMM_LEN_W-1:0] WORD_OCTETS = 14'd8;
  localparam [JMM_LEN_W-1:0] TWO_WORD_OCTETS = 14'd16;
  localparam [JMM_LEN_W-1:0] THREE_WORD_OCTETS = 14'd24;
  localparam [JMM_LEN_W-1:0] MIN_DATA = JMM_MIN_DATA_OCTETS[JMM_LEN_W-1:0];
  localparam [JMM_LEN_W-1:0] CUT_OCTETS = JMM_MIN_REMAINDER[JMM_LEN_W-1:0] + WORD_OCTETS;
  localparam [JMM_LEN_W-1:0] NEXT_CUT_OCTETS = CUT_OCTETS + WORD_OCTETS;

  // INPUT SIDE
  // A cycle with ready and no valid inside a frame is an underrun, here or at
  // the class port. The beat accepted after it carries a mark, so every beat
  // taken before the gap is still sent.
  reg  in_frame_q;  // beats of a frame accepted, tlast not yet
  reg  gap_seen_q;
  reg  pending_q;  // first beat taken, frame neither started nor dropped

  wire skid_ready;
  wire first_take = first_offer && txm_tready;
  wire drop_head;

  assign first_offer   = tas_tvalid && !in_frame_q;
  assign txm_tready    = skid_ready && accept_enable;
  assign frame_waiting = pending_q || first_offer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      gap_seen_q <= 1'b0;
      pending_q  <= 1'b0;
    end else begin
      if (tas_tvalid && txm_tready) begin
        in_frame_q <= !tas_tlast;
        gap_seen_q <= 1'b0;
      end else if (in_frame_q && txm_tready) begin
        gap_seen_q <= 1'b1;
      end

      if (first_take) begin
        pending_q <= 1'b1;
      end else if (frame_start || drop_head) begin
        pending_q <= 1'b0;
      end
    end
  end

  // SKID BUFFER
  wire [    BEAT_W-1:0] beat_data;
  wire                  beat_valid;
  wire                  beat_pop;
  wire [JMM_DATA_W-1:0] beat_tdata;
  wire [JMM_KEEP_W-1:0] beat_tkeep;
  wire                  beat_tlast;
  wire [          31:0] beat_tuser;
  wire                  beat_gap;

  jmm_skid #(
      .WIDTH(BEAT_W)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_data       ({gap_seen_q || tas_gap, tas_tuser, tas_tlast, tas_tkeep, tas_tdata}),
      .in_valid      (tas_tvalid && accept_enable),
      .skid_in_ready (skid_ready),
      .skid_out_data (beat_data),
      .skid_out_valid(beat_valid),
      .out_ready     (beat_pop)
  );

  assign {beat_gap, beat_tuser, beat_tlast, beat_tkeep, beat_tdata} = beat_data;

  // FRAME STATE
  reg open_q;  // frame started, words left
  reg client_done_q;  // client data consumed, padding left
  reg over_q;  // over-length, words up to the limit
  reg drain_q;
  reg dropping_q;  // drain of a frame dropped at link down
  reg [JMM_LEN_W-1:0] data_rem_q;
  reg data_le8_q;
  reg [JMM_LEN_W-1:0] frame_rem_q;
  reg frame_le8_q;
  reg frame_le16_q;
  reg rem_cut_q;  // the minimum remainder is left after this word

  wire client_word = open_q && !client_done_q;
  wire [JMM_LEN_W-1:0] start_frame_len = frame_over ? limit_len :
      (head_len < MIN_DATA) ? MIN_DATA : head_len;

  assign head_valid = beat_valid && !open_q && !drain_q;
  assign head_len   = beat_tuser[JMM_EG_LEN_LSB+:JMM_LEN_W];
  assign head_tsreq = beat_tuser[JMM_EG_TSREQ_BIT];
  assign head_tag   = beat_tuser[JMM_EG_TAG_LSB+:JMM_TAG_W];

  assign drop_head  = head_valid && link_down && !frame_start;
  assign beat_pop   = drain_q || drop_head || (word_pull && client_word);

  // EXPECTED KEEP OF THE CLIENT WORD
  wire [JMM_KEEP_W-1:0] keep_mask;
  wire [JMM_DATA_W-1:0] data_mask;

  genvar octet;
  generate
    for (octet = 0; octet < JMM_KEEP_W; octet = octet + 1) begin : g_mask
      localparam [3:0] LANE = octet;
      assign keep_mask[octet]      = !data_le8_q || (data_rem_q[3:0] > LANE);
      assign data_mask[octet*8+:8] = {8{keep_mask[octet]}};
    end
  endgenerate

  // WORD TO THE DECISION
  assign word_valid = open_q && (client_done_q || beat_valid);
  assign word_data = client_done_q ? {JMM_DATA_W{1'b0}} : (beat_tdata & data_mask);
  assign word_last = frame_le8_q && !over_q;
  assign word_limit = frame_le8_q && over_q;
  assign word_count = frame_le8_q ? frame_rem_q[3:0] : 4'd8;
  assign word_gap = client_word && beat_valid && beat_gap;
  assign word_bad   = client_word && beat_valid &&
      ((beat_tlast != data_le8_q) || (beat_tkeep != keep_mask));
  assign rem_le16 = frame_le16_q;
  assign rem_cut = rem_cut_q;

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      client_done_q <= 1'b0;
      over_q        <= 1'b0;
      drain_q       <= 1'b0;
      dropping_q    <= 1'b0;
      data_le8_q    <= 1'b0;
      frame_le8_q   <= 1'b0;
      frame_le16_q  <= 1'b0;
      rem_cut_q     <= 1'b0;
      data_rem_q    <= {JMM_LEN_W{1'b0}};
      frame_rem_q   <= {JMM_LEN_W{1'b0}};
      drop_event    <= 1'b0;
    end else begin
      drop_event <= (drop_head && beat_tlast) || (dropping_q && beat_valid && beat_tlast);

      if (frame_start) begin
        open_q        <= 1'b1;
        client_done_q <= 1'b0;
        over_q        <= frame_over;
        data_rem_q    <= head_len;
        data_le8_q    <= head_len <= WORD_OCTETS;
        frame_rem_q   <= start_frame_len;
        frame_le8_q   <= start_frame_len <= WORD_OCTETS;
        frame_le16_q  <= start_frame_len <= TWO_WORD_OCTETS;
        rem_cut_q     <= start_frame_len >= CUT_OCTETS;
      end else if (frame_abort || frame_drop) begin
        open_q  <= 1'b0;
        drain_q <= 1'b1;
      end else if (word_pull) begin
        open_q       <= !frame_le8_q || over_q;
        frame_rem_q  <= frame_rem_q - WORD_OCTETS;
        frame_le8_q  <= frame_le16_q;
        frame_le16_q <= frame_rem_q <= THREE_WORD_OCTETS;
        rem_cut_q    <= frame_rem_q >= NEXT_CUT_OCTETS;
        if (client_word) begin
          client_done_q <= data_le8_q;
          data_rem_q    <= data_rem_q - WORD_OCTETS;
          data_le8_q    <= data_rem_q <= TWO_WORD_OCTETS;
        end
      end

      // A dropped frame leaves from its head beat at one beat a cycle. A
      // paused frame dropped at link down still has its tlast beat to come.
      if (drop_head) begin
        drain_q    <= !beat_tlast;
        dropping_q <= !beat_tlast;
      end else if (frame_drop) begin
        dropping_q <= 1'b1;
      end else if (drain_q && beat_valid && beat_tlast) begin
        drain_q    <= 1'b0;
        dropping_q <= 1'b0;
      end
    end
  end

endmodule
