// Supervision receiver that watches one ring input and queues an op per good supervision frame.
`include "crs_defs.vh"

module crs_sup_rx #(
    parameter PORT = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          47:0] cfg_own_mac,
    input  wire                  cfg_ring_on,
    input  wire [           7:0] s_tdata,
    input  wire                  s_tvalid,
    input  wire                  s_tready,
    input  wire                  s_tlast,
    input  wire                  s_tuser,
    output wire                  sup_op_valid,
    input  wire                  sup_op_ready,
    output wire [`CRS_SUP_W-1:0] sup_op_data
);

  localparam QUEUE_DEPTH = 2;
  localparam [`CRS_LEN_W-1:0] LAST_KEPT_BYTE = `CRS_MAX_FRAME_BYTES - 12'd1;
  localparam [`CRS_LEN_W-1:0] MIN_LAST_BYTE = `CRS_MIN_FRAME_BYTES - 12'd1;
  localparam [`CRS_LEN_W-1:0] TAG_HEADER_LAST = 12'd13;  // LSDU size plus this is the last index
  localparam [`CRS_LEN_W-1:0] VLAN_TAG_HEADER_LAST = 12'd17;
  localparam [7:0] TLV_NODE = 8'd23;
  localparam [7:0] TLV_REDBOX = 8'd30;
  localparam [7:0] TLV_MAC_LENGTH = 8'd6;

  // Byte positions counted as if there were no VLAN tag, from the outer EtherType on.
  localparam [`CRS_LEN_W-1:0] AT_TYPE = 12'd13;
  localparam [`CRS_LEN_W-1:0] AT_PATH = 12'd15;
  localparam [`CRS_LEN_W-1:0] AT_PAYLOAD_TYPE = 12'd19;
  localparam [`CRS_LEN_W-1:0] AT_NODE_TLV = 12'd25;
  localparam [`CRS_LEN_W-1:0] AT_NODE_MAC_FIRST = 12'd26;
  localparam [`CRS_LEN_W-1:0] AT_NODE_MAC_LAST = 12'd31;
  localparam [`CRS_LEN_W-1:0] AT_REDBOX_TLV = 12'd33;
  localparam [`CRS_LEN_W-1:0] AT_REDBOX_MAC_FIRST = 12'd34;
  localparam [`CRS_LEN_W-1:0] AT_REDBOX_MAC_LAST = 12'd39;

  // FRAME STATE
  reg flush_reg;  // first frame after init, discarded by the ingress too
  reg [`CRS_LEN_W-1:0] count_reg;  // byte index of the next beat
  reg long_reg;  // past 1,536 bytes
  reg [7:0] prev_reg;  // byte before this beat
  reg [47:0] sa_reg;
  reg vlan_reg;
  reg tag_reg;
  reg sup_type_reg;
  reg node_tlv_reg;
  reg redbox_tlv_reg;
  reg [`CRS_LEN_W-1:0] expected_last_reg;  // last byte index that the LSDU size allows
  reg [47:0] node_mac_reg;
  reg [47:0] redbox_mac_reg;

  // END STAGE
  reg end_good_reg;

  // BEAT CLASSES
  wire beat = s_tvalid && s_tready;
  wire frame_beat = beat && !flush_reg;
  wire [15:0] word = {prev_reg, s_tdata};
  wire [`CRS_LEN_W-1:0] position = vlan_reg ? count_reg - 12'd4 : count_reg;
  wire in_place = !vlan_reg || (count_reg >= 12'd16);  // past the VLAN TCI
  wire at_type = (count_reg == AT_TYPE);
  wire at_vlan_type = vlan_reg && (count_reg == AT_TYPE + 12'd4);
  wire at_path = in_place && (position == AT_PATH);
  wire at_payload_type = in_place && (position == AT_PAYLOAD_TYPE);
  wire at_node_tlv = in_place && (position == AT_NODE_TLV);
  wire at_redbox_tlv = in_place && (position == AT_REDBOX_TLV);
  wire in_node_mac = in_place && (position >= AT_NODE_MAC_FIRST) && (position <= AT_NODE_MAC_LAST);
  wire in_redbox_mac = in_place && (position >= AT_REDBOX_MAC_FIRST) &&
      (position <= AT_REDBOX_MAC_LAST);
  wire tlv_mac = (word == {TLV_NODE, TLV_MAC_LENGTH});
  wire tlv_redbox = (word == {TLV_REDBOX, TLV_MAC_LENGTH});

  // PARSE
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg         <= 1'b1;
      count_reg         <= {`CRS_LEN_W{1'b0}};
      long_reg          <= 1'b0;
      prev_reg          <= 8'd0;
      sa_reg            <= 48'd0;
      vlan_reg          <= 1'b0;
      tag_reg           <= 1'b0;
      sup_type_reg      <= 1'b0;
      node_tlv_reg      <= 1'b0;
      redbox_tlv_reg    <= 1'b0;
      expected_last_reg <= {`CRS_LEN_W{1'b0}};
      node_mac_reg      <= 48'd0;
      redbox_mac_reg    <= 48'd0;
    end else begin
      if (beat && flush_reg && s_tlast) begin
        flush_reg <= 1'b0;
      end

      if (frame_beat) begin
        prev_reg <= s_tdata;

        // The flags of a frame are cleared at the next frame's first byte, so that they are
        // still there for the op built in the cycle after the last beat.
        if (count_reg == 12'd0) begin
          vlan_reg       <= 1'b0;
          tag_reg        <= 1'b0;
          sup_type_reg   <= 1'b0;
          node_tlv_reg   <= 1'b0;
          redbox_tlv_reg <= 1'b0;
        end

        if (s_tlast) begin
          count_reg <= {`CRS_LEN_W{1'b0}};
          long_reg  <= 1'b0;
        end else begin
          if (count_reg == LAST_KEPT_BYTE) begin
            long_reg <= 1'b1;
          end else if (!long_reg) begin
            count_reg <= count_reg + 12'd1;
          end

          if ((count_reg >= 12'd6) && (count_reg <= 12'd11)) begin
            sa_reg <= {sa_reg[39:0], s_tdata};
          end
          if (at_type) begin
            vlan_reg <= (word == `CRS_ETYPE_VLAN);
            tag_reg  <= (word == `CRS_ETYPE_HSR);
          end
          if (at_vlan_type) begin
            tag_reg <= (word == `CRS_ETYPE_HSR);
          end
          if (at_path) begin
            expected_last_reg <= word[11:0] + (vlan_reg ? VLAN_TAG_HEADER_LAST : TAG_HEADER_LAST);
          end
          if (at_payload_type) begin
            sup_type_reg <= (word == `CRS_ETYPE_SUP);
          end
          if (at_node_tlv) begin
            node_tlv_reg <= tlv_mac;
          end
          if (at_redbox_tlv) begin
            redbox_tlv_reg <= tlv_redbox;
          end
          if (in_node_mac) begin
            node_mac_reg <= {node_mac_reg[39:0], s_tdata};
          end
          if (in_redbox_mac) begin
            redbox_mac_reg <= {redbox_mac_reg[39:0], s_tdata};
          end
        end
      end
    end
  end

  // GOOD END
  // A frame whose last byte is at index 1,535 is still whole, so long_reg is set only by a
  // beat past that index.
  wire length_ok = !long_reg && (count_reg >= MIN_LAST_BYTE);
  wire size_ok = (count_reg == expected_last_reg);
  wire frame_good = tag_reg && sup_type_reg && node_tlv_reg && !s_tuser && length_ok && size_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_good_reg <= 1'b0;
    end else begin
      end_good_reg <= frame_beat && s_tlast && frame_good;
    end
  end

  // The op is built in the cycle after the last beat, before the next frame's first beat has
  // changed any field.
  wire push = end_good_reg && cfg_ring_on && (sa_reg != cfg_own_mac);
  reg [`CRS_SUP_W-1:0] op_entry;

  always @(*) begin
    op_entry = {`CRS_SUP_W{1'b0}};
    op_entry[`CRS_SUP_PORT] = (PORT == 1);
    op_entry[`CRS_SUP_NODE] = node_mac_reg;
    op_entry[`CRS_SUP_REDBOX] = redbox_tlv_reg ? redbox_mac_reg : 48'd0;
    op_entry[`CRS_SUP_REDBOX_VALID] = redbox_tlv_reg;
  end

  // OP QUEUE
  // The queue cannot fill. Supervision frames on one ring input end at least 224 cycles apart
  // at line rate, and an op leaves the queue within two issue waits of at most 66 cycles.
  wire queue_ready;

  crs_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(`CRS_SUP_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(queue_ready),
      .s_data (op_entry),
      .m_valid(sup_op_valid),
      .m_ready(sup_op_ready),
      .m_data (sup_op_data)
  );

  wire unused_queue_ready = queue_ready;

endmodule
