// Egress acceptance and merge

module gq_tx_merge
  import gq_pkg::*;
  import gq_tx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        tx_in_tvalid,
    output logic                        tx_in_tready,
    input  logic           [DATA_W-1:0] tx_in_tdata,
    input  logic           [KEEP_W-1:0] tx_in_tkeep,
    input  logic                        tx_in_tlast,
    input  gq_tx_in_user_t              tx_in_tuser,
    input  logic                        inj_valid,
    output logic                        inj_ready,
    input  logic           [DATA_W-1:0] inj_data,
    input  logic           [KEEP_W-1:0] inj_keep,
    input  logic                        inj_last,
    input  gq_inj_desc_t                inj_desc,
    input  logic                        room,
    output logic                        acc_valid,
    output logic                        acc_tmpl,
    output gq_tx_beat_t                 acc_beat,
    output logic           [KEEP_W-1:0] acc_keep,
    output logic                        frame_push,
    output gq_tx_frame_t                frame_info,
    output logic                        parse_valid,
    output logic                        parse_last,
    output logic                        span_push,
    output gq_tx_span_t                 span,
    output logic                        port_push,
    output logic                        port_ptp
);

  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam int unsigned HDR_FIRST = 12;
  localparam int unsigned HDR_BYTES = 20;
  localparam int unsigned REACH_W = OFF_IDX_W + 3;
  localparam int unsigned WORDS = DATA_W / 32;
  localparam int unsigned WORD_W = $clog2(WORDS);

  function automatic logic [7:0] hdr_byte(input logic [8*HDR_BYTES-1:0] hdr,
                                          input int unsigned index);
    return hdr[8*(index-HDR_FIRST)+:8];
  endfunction

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == ETH_VLAN_C) || (value == ETH_VLAN_S);
  endfunction

  // Acceptance state
  logic             sync_q;
  logic             busy_q;
  logic             cur_inj_q;
  logic             cur_tmpl_q;
  logic             last_inj_q;
  logic [IDX_W-1:0] idx_q;
  logic [IDX_W-1:0] parse_end_q;
  logic             parse_done_q;

  logic             tx_ready;
  logic             inj_ready_c;
  logic             tx_acc;
  logic             inj_acc;
  logic             first;

  // Choose the source at frame boundaries
  always_comb begin
    if (!sync_q) begin
      tx_ready    = 1'b1;
      inj_ready_c = 1'b0;
    end else if (busy_q) begin
      tx_ready    = !cur_inj_q && (cur_tmpl_q || room);
      inj_ready_c = cur_inj_q && room;
    end else begin
      tx_ready    = room && !(inj_valid && !last_inj_q);
      inj_ready_c = room && !(tx_in_tvalid && last_inj_q);
    end
  end

  assign tx_in_tready = rst_n && tx_ready;
  assign inj_ready    = rst_n && inj_ready_c;
  assign tx_acc       = sync_q && tx_in_tvalid && tx_in_tready;
  assign inj_acc      = inj_valid && inj_ready;
  assign first        = !busy_q;

  // Accepted beat
  assign acc_valid    = tx_acc || inj_acc;
  assign acc_tmpl     = busy_q ? cur_tmpl_q : tx_acc && tx_in_tuser.tmpl;

  assign acc_keep     = inj_acc ? inj_keep : tx_in_tkeep;

  always_comb begin
    acc_beat.data      = inj_acc ? inj_data : tx_in_tdata;
    acc_beat.last_byte = keep_last_byte(acc_keep);
    acc_beat.last      = inj_acc ? inj_last : tx_in_tlast;
    acc_beat.err       = tx_acc && tx_in_tlast && tx_in_tuser.err;
    acc_beat.idx       = first ? '0 : idx_q;
  end

  // Frame facts for the rewrite
  assign frame_push = acc_valid && first;

  // Pass the engine fields ungated to keep the handshake out of the timestamp
  // sum. The rewrite reads them only for injected frames.
  always_comb begin
    frame_info.tmpl     = acc_tmpl;
    frame_info.inj      = inj_acc;
    frame_info.ts_req   = tx_acc && tx_in_tuser.ts_req;
    frame_info.ts_write = inj_desc.ts_write;
    frame_info.delta    = inj_desc.delta[DELTA_W-1:0];
    frame_info.ts       = inj_desc.ts;
  end

  // Track frames at the acceptance point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_q     <= 1'b0;
      busy_q     <= 1'b0;
      cur_inj_q  <= 1'b0;
      cur_tmpl_q <= 1'b0;
      last_inj_q <= 1'b0;
      idx_q      <= '0;
    end else begin
      if (!sync_q && tx_in_tvalid && tx_in_tlast) sync_q <= 1'b1;
      if (acc_valid) begin
        busy_q <= !acc_beat.last;
        idx_q  <= acc_beat.last ? '0 : (acc_beat.idx == IDX_MAX ? IDX_MAX : acc_beat.idx + 1'b1);
        if (first) begin
          cur_inj_q  <= inj_acc;
          cur_tmpl_q <= acc_tmpl;
          last_inj_q <= inj_acc;
        end
      end
    end
  end

  // Cut each frame for the parser after the beat that holds its last field.
  // The parser result then arrives early enough for the rewrite of long frames.
  assign parse_valid = acc_valid && !parse_done_q;
  assign parse_last  = acc_beat.last || (acc_beat.idx == parse_end_q);

  always_ff @(posedge clk) begin
    if (!rst_n) parse_done_q <= 1'b0;
    else if (acc_valid) parse_done_q <= !acc_beat.last && (parse_done_q || parse_last);
  end

  // Compare the header fields of each first beat as they arrive, and register
  // only the results
  logic [8*HDR_BYTES-1:0]      hdr;
  logic                        tag_outer;
  logic                        tag_inner;
  logic [            2:0]      stack_l2;
  logic [            2:0]      stack_ip4;
  logic [            2:0]      stack_ip6;
  logic [            2:0][3:0] stack_ihl;

  assign hdr = acc_beat.data[8*HDR_FIRST+:8*HDR_BYTES];

  always_comb begin
    for (int unsigned v = 0; v < 3; v++) begin
      logic [15:0] ether_type;
      ether_type = {hdr_byte(hdr, 12 + 4 * v), hdr_byte(hdr, 13 + 4 * v)};
      stack_l2[v] = ether_type == ETH_PTP;
      stack_ip4[v] = (ether_type == ETH_IPV4) && (hdr_byte(hdr, 23 + 4 * v) == IP_PROTO_UDP) &&
          ((hdr_byte(hdr, 20 + 4 * v) & 8'h3F) == 8'h00) && (hdr_byte(hdr, 21 + 4 * v) == 8'h00);
      stack_ip6[v] = (ether_type == ETH_IPV6) && (hdr_byte(hdr, 20 + 4 * v) == IP_PROTO_UDP);
      stack_ihl[v] = hdr_byte(hdr, 14 + 4 * v) [3:0];
    end

    tag_outer = is_tpid({hdr_byte(hdr, 12), hdr_byte(hdr, 13)});
    tag_inner = tag_outer && is_tpid({hdr_byte(hdr, 16), hdr_byte(hdr, 17)});
  end

  logic            hdr_fresh_q;
  logic            hdr_pipe_q;
  logic            tag_outer_q;
  logic            tag_inner_q;
  logic [2:0]      stack_l2_q;
  logic [2:0]      stack_ip4_q;
  logic [2:0]      stack_ip6_q;
  logic [2:0][3:0] stack_ihl_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_fresh_q <= 1'b0;
      hdr_pipe_q  <= 1'b0;
    end else begin
      hdr_fresh_q <= frame_push;
      hdr_pipe_q  <= !acc_tmpl;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_push) begin
      tag_outer_q <= tag_outer;
      tag_inner_q <= tag_inner;
      stack_l2_q  <= stack_l2;
      stack_ip4_q <= stack_ip4;
      stack_ip6_q <= stack_ip6;
      stack_ihl_q <= stack_ihl;
    end
  end

  // Decode the header stack as the parser does
  logic [          1:0] vlans;
  logic                 dec_l2;
  logic                 dec_ip4;
  logic                 dec_ip6;
  logic [          3:0] dec_ihl;
  logic [OFF_IDX_W-1:0] off_idx;
  logic [  REACH_W-1:0] reach;
  logic [  REACH_W-1:0] first_byte;
  logic [    IDX_W-1:0] dec_end;

  always_comb begin
    vlans   = tag_inner_q ? 2'd2 : (tag_outer_q ? 2'd1 : 2'd0);

    dec_l2  = stack_l2_q[vlans];
    dec_ip4 = stack_ip4_q[vlans];
    dec_ip6 = stack_ip6_q[vlans];
    dec_ihl = (stack_ihl_q[vlans] < IHL_MIN) ? IHL_MIN : stack_ihl_q[vlans];

    off_idx = '0;
    if (dec_l2) off_idx = OFF_IDX_W'(3) + OFF_IDX_W'(vlans);
    else if (dec_ip4) off_idx = OFF_IDX_W'(5) + OFF_IDX_W'(vlans) + OFF_IDX_W'(dec_ihl);
    else if (dec_ip6) off_idx = OFF_IDX_W'(15) + OFF_IDX_W'(vlans);

    // First changed byte: the UDP checksum, or the correctionField on L2
    reach = REACH_W'({off_idx, 2'b10}) + REACH_W'(PARSE_REACH);
    first_byte = dec_l2 ? REACH_W'({off_idx, 2'b10}) + REACH_W'(PTP_OFF_CORR) : REACH_W'({off_idx, 2'b00});

    span.may = dec_l2 || dec_ip4 || dec_ip6;
    span.first = first_byte[REACH_W-1:5];
    dec_end = span.may ? reach[REACH_W-1:5] : IDX_W'(2);
  end

  assign span_push = hdr_fresh_q && hdr_pipe_q;

  // Compare the first halfword of every 32-bit word of each beat with the PTP
  // ports, and register only the results. A port counts only when the beat
  // holds both of its bytes.
  logic [WORDS-1:0] port_hit;
  logic [WORDS-1:0] port_hit_q;
  logic             port_beat_q;
  logic             port_last_q;
  logic [IDX_W-1:0] port_idx_q;

  always_comb begin
    for (int unsigned w = 0; w < WORDS; w++) begin
      logic [15:0] dport;
      dport = {acc_beat.data[32*w+:8], acc_beat.data[32*w+8+:8]};
      port_hit[w] = ((dport == UDP_PTP_EVENT) || (dport == UDP_PTP_GENERAL))
          && (!acc_beat.last || acc_beat.last_byte > BYTE_W'(4 * w));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) port_beat_q <= 1'b0;
    else port_beat_q <= acc_valid && !acc_tmpl;
  end

  always_ff @(posedge clk) begin
    port_hit_q  <= port_hit;
    port_last_q <= acc_beat.last;
    port_idx_q  <= acc_beat.idx;
  end

  // Settle once per frame whether it is PTP. The UDP destination port sits in
  // the word ahead of the checksum, so it arrives no later than the first beat
  // that can be held, and a frame that ends before it is not PTP.
  logic                 dec_udp;
  logic [OFF_IDX_W-1:0] port_word;
  logic                 udp_q;
  logic [    IDX_W-1:0] port_at_q;
  logic [   WORD_W-1:0] port_sel_q;

  assign dec_udp   = dec_ip4 || dec_ip6;
  assign port_word = off_idx - 1'b1;

  always_ff @(posedge clk) begin
    if (hdr_fresh_q) begin
      udp_q      <= dec_udp;
      port_at_q  <= IDX_W'(port_word[OFF_IDX_W-1:WORD_W]);
      port_sel_q <= port_word[WORD_W-1:0];
    end
  end

  always_comb begin
    port_push = 1'b0;
    port_ptp  = 1'b0;
    if (port_beat_q) begin
      if (hdr_fresh_q) begin
        port_push = !dec_udp || port_last_q;
        port_ptp  = dec_l2;
      end else if (udp_q && port_idx_q == port_at_q) begin
        port_push = 1'b1;
        port_ptp  = port_hit_q[port_sel_q];
      end else if (udp_q && port_last_q && port_idx_q < port_at_q) begin
        port_push = 1'b1;
      end
    end
  end

  // The engine delta is a sign-extended 17-bit value
  logic unused_bits;
  assign unused_bits = ^{reach[4:0], first_byte[4:0], inj_desc.delta[CORR_W-1:DELTA_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) parse_end_q <= IDX_MAX;
    else if (hdr_fresh_q) parse_end_q <= dec_end;
  end

endmodule
