// Synthesized RedBox netlist from X, through two resets and light traffic.
`timescale 1ns / 1ps
`include "crs_defs.vh"

module crs_redbox_reset_tb;

  localparam integer RESET_CYCLES = 16;
  localparam integer SETTLE_CYCLES = 400;
  localparam integer FRAMES = 12;
  localparam integer FRAME_BYTES = 64;
  localparam integer DRAIN_CYCLES = 3000;
  localparam integer WATCHDOG = 100000;
  localparam integer CONTROL_W = 26;
  localparam integer DATA_W = 64;
  localparam [47:0] OWN_MAC = 48'h02_11_22_33_44_55;
  localparam [47:0] PROXY_MAC = 48'h02_AA_BB_CC_DD_00;
  localparam [1:0] RESP_OKAY = 2'b00;

  reg                            clk = 1'b0;
  reg                            rst_n = 1'b0;

  reg     [                 7:0] in_tdata                          [0:3];
  reg     [                 3:0] in_tvalid = 4'b0;
  reg     [                 3:0] in_tlast = 4'b0;
  reg     [                 3:0] in_tuser = 4'b0;
  reg     [                 3:0] out_tready = 4'b0;

  reg     [`CRS_AXIL_ADDR_W-1:0] awaddr = {`CRS_AXIL_ADDR_W{1'b0}};
  reg                            awvalid = 1'b0;
  reg     [                31:0] wdata = 32'd0;
  reg                            wvalid = 1'b0;
  reg                            bready = 1'b0;
  reg     [`CRS_AXIL_ADDR_W-1:0] araddr = {`CRS_AXIL_ADDR_W{1'b0}};
  reg                            arvalid = 1'b0;
  reg                            rready = 1'b0;


  wire    [                 3:0] gate_in_tready;
  wire    [                31:0] gate_out_tdata;
  wire    [                 3:0] gate_out_tvalid;
  wire    [                 3:0] gate_out_tlast;
  wire    [                 3:0] gate_out_tuser;
  wire                           gate_awready;
  wire                           gate_wready;
  wire    [                 1:0] gate_bresp;
  wire                           gate_bvalid;
  wire                           gate_arready;
  wire    [                31:0] gate_rdata;
  wire    [                 1:0] gate_rresp;
  wire                           gate_rvalid;
  wire                           gate_irq;

  wire    [       CONTROL_W-1:0] gate_control;

  integer                        errors = 0;
  integer                        beats = 0;
  integer                        reads = 0;
  integer                        cycle = 0;
  integer                        seed = 1;
  integer                        port;
  integer                        ready_port;
  integer                        first_beats = 0;
  reg     [                 3:0] marker_seen = 4'b0;
  integer                        frame;

  always #1.5 clk = !clk;

  // DESIGNS
  crs_redbox_gates u_gates (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ring_a_tdata (in_tdata[0]),
      .s_ring_a_tvalid(in_tvalid[0]),
      .s_ring_a_tready(gate_in_tready[0]),
      .s_ring_a_tlast (in_tlast[0]),
      .s_ring_a_tuser (in_tuser[0]),
      .s_ring_b_tdata (in_tdata[1]),
      .s_ring_b_tvalid(in_tvalid[1]),
      .s_ring_b_tready(gate_in_tready[1]),
      .s_ring_b_tlast (in_tlast[1]),
      .s_ring_b_tuser (in_tuser[1]),
      .s_inter_tdata  (in_tdata[2]),
      .s_inter_tvalid (in_tvalid[2]),
      .s_inter_tready (gate_in_tready[2]),
      .s_inter_tlast  (in_tlast[2]),
      .s_inter_tuser  (in_tuser[2]),
      .s_host_tdata   (in_tdata[3]),
      .s_host_tvalid  (in_tvalid[3]),
      .s_host_tready  (gate_in_tready[3]),
      .s_host_tlast   (in_tlast[3]),
      .s_host_tuser   (in_tuser[3]),
      .m_ring_a_tdata (gate_out_tdata[7:0]),
      .m_ring_a_tvalid(gate_out_tvalid[0]),
      .m_ring_a_tready(out_tready[0]),
      .m_ring_a_tlast (gate_out_tlast[0]),
      .m_ring_a_tuser (gate_out_tuser[0]),
      .m_ring_b_tdata (gate_out_tdata[15:8]),
      .m_ring_b_tvalid(gate_out_tvalid[1]),
      .m_ring_b_tready(out_tready[1]),
      .m_ring_b_tlast (gate_out_tlast[1]),
      .m_ring_b_tuser (gate_out_tuser[1]),
      .m_inter_tdata  (gate_out_tdata[23:16]),
      .m_inter_tvalid (gate_out_tvalid[2]),
      .m_inter_tready (out_tready[2]),
      .m_inter_tlast  (gate_out_tlast[2]),
      .m_inter_tuser  (gate_out_tuser[2]),
      .m_host_tdata   (gate_out_tdata[31:24]),
      .m_host_tvalid  (gate_out_tvalid[3]),
      .m_host_tready  (out_tready[3]),
      .m_host_tlast   (gate_out_tlast[3]),
      .m_host_tuser   (gate_out_tuser[3]),
      .s_axil_awaddr  (awaddr),
      .s_axil_awprot  (3'b000),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (gate_awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (4'hF),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (gate_wready),
      .s_axil_bresp   (gate_bresp),
      .s_axil_bvalid  (gate_bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arprot  (3'b000),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (gate_arready),
      .s_axil_rdata   (gate_rdata),
      .s_axil_rresp   (gate_rresp),
      .s_axil_rvalid  (gate_rvalid),
      .s_axil_rready  (rready),
      .irq            (gate_irq)
  );

  assign gate_control = {
    gate_in_tready,
    gate_out_tvalid,
    gate_out_tlast,
    gate_out_tuser,
    gate_awready,
    gate_wready,
    gate_bresp,
    gate_bvalid,
    gate_arready,
    gate_rresp,
    gate_rvalid,
    gate_irq
  };

  // CHECKS
  // Every control output must be known from the first cycle after reset, whether or not a valid
  // qualifies it. Stream and read data must be known on beats. The first beat of every output
  // after reset is the marker beat (tdata 0, tlast 1, tuser 1).
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      marker_seen = 4'b0;
    end else if (^gate_control === 1'bx) begin
      errors = errors + 1;
      if (errors < 10) $display("ERROR cycle %0d: unknown control output %b", cycle, gate_control);
    end else begin
      for (port = 0; port < 4; port = port + 1) begin
        if (gate_out_tvalid[port] && out_tready[port]) begin
          beats = beats + 1;
          if (^gate_out_tdata[port*8+:8] === 1'bx) begin
            errors = errors + 1;
            if (errors < 10) $display("ERROR cycle %0d: unknown byte on output %0d", cycle, port);
          end else if (!marker_seen[port] &&
                       {gate_out_tdata[port*8+:8], gate_out_tlast[port], gate_out_tuser[port]} !==
                       10'b0000_0000_11) begin
            errors = errors + 1;
            if (errors < 10)
              $display(
                  "ERROR cycle %0d: output %0d starts with byte %h, tlast %b, tuser %b",
                  cycle,
                  port,
                  gate_out_tdata[port*8+:8],
                  gate_out_tlast[port],
                  gate_out_tuser[port]
              );
          end
          marker_seen[port] = 1'b1;
        end
      end
      if (gate_rvalid && rready && ^gate_rdata === 1'bx) begin
        errors = errors + 1;
        if (errors < 10) $display("ERROR cycle %0d: unknown read data", cycle);
      end
    end
  end

  // The low bits of $random repeat with a short period, so every draw takes its top bits.
  function integer draw(input integer range);
    draw = ({$random(seed)} >> 16) % range;
  endfunction

  // OUTPUT READY
  // Outputs take a byte in three cycles of four, and the readies do not follow reset.
  always @(posedge clk) begin
    for (ready_port = 0; ready_port < 4; ready_port = ready_port + 1)
    out_tready[ready_port] <= draw(4) != 0;
  end

  // WATCHDOG
  initial begin
    #(WATCHDOG * 3.0);
    $display("TEST FAILED gates_redbox, no end after %0d cycles", WATCHDOG);
    $finish;
  end

  // REGISTER ACCESS
  // Handshakes are sampled on the falling edge, away from the netlist's own clock edge.
  task write_register(input [`CRS_AXIL_ADDR_W-1:0] address, input [31:0] value);
    reg address_taken;
    reg data_taken;
    reg response;
    begin
      @(posedge clk);
      awaddr  <= address;
      awvalid <= 1'b1;
      wdata   <= value;
      wvalid  <= 1'b1;
      bready  <= 1'b1;
      address_taken = 1'b0;
      data_taken = 1'b0;
      response = 1'b0;
      while (!response) begin
        @(negedge clk);
        response = gate_bvalid === 1'b1 && address_taken && data_taken;
        if (response && gate_bresp !== RESP_OKAY) begin
          errors = errors + 1;
          $display("ERROR write of %h to %h answered %b", value, address, gate_bresp);
        end
        address_taken = address_taken || gate_awready === 1'b1;
        data_taken = data_taken || gate_wready === 1'b1;
        @(posedge clk);
        if (address_taken) awvalid <= 1'b0;
        if (data_taken) wvalid <= 1'b0;
        if (response) bready <= 1'b0;
      end
    end
  endtask

  task read_register(input [`CRS_AXIL_ADDR_W-1:0] address, input [31:0] expected);
    reg address_taken;
    reg response;
    begin
      @(posedge clk);
      araddr  <= address;
      arvalid <= 1'b1;
      rready  <= 1'b1;
      address_taken = 1'b0;
      response = 1'b0;
      while (!response) begin
        @(negedge clk);
        response = gate_rvalid === 1'b1 && address_taken;
        if (response) begin
          reads = reads + 1;
          if (gate_rresp !== RESP_OKAY || gate_rdata !== expected) begin
            errors = errors + 1;
            $display("ERROR read of %h returned %h, %b, expected %h", address, gate_rdata,
                     gate_rresp, expected);
          end
        end
        address_taken = address_taken || gate_arready === 1'b1;
        @(posedge clk);
        if (address_taken) arvalid <= 1'b0;
        if (response) rready <= 1'b0;
      end
    end
  endtask

  // FRAME SOURCE
  // A broadcast frame from the given input. A frame from the host carries our own SA.
  task send_frame(input integer input_port, input [47:0] source, input integer length);
    integer position;
    reg [111:0] header;
    reg taken;
    begin
      header   = {48'hFF_FF_FF_FF_FF_FF, source, 16'h0800};
      position = 0;
      @(posedge clk);
      while (position < length) begin
        in_tdata[input_port]  <= position < 14 ? header[111-8*position-:8] : position[7:0];
        in_tvalid[input_port] <= 1'b1;
        in_tlast[input_port]  <= position == length - 1;
        in_tuser[input_port]  <= 1'b0;
        @(negedge clk);
        taken = gate_in_tready[input_port] === 1'b1;
        @(posedge clk);
        if (taken) position = position + 1;
      end
      in_tvalid[input_port] <= 1'b0;
      in_tlast[input_port]  <= 1'b0;
    end
  endtask

  task reset_design;
    begin
      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    for (port = 0; port < 4; port = port + 1) in_tdata[port] = 8'd0;

    // First reset from X. Identity and status take their reset values, then the supervision
    // period is shortened and the reboot interval ended.
    reset_design();
    repeat (SETTLE_CYCLES) @(posedge clk);
    read_register(`CRS_REG_ID, `CRS_ID_VALUE);
    read_register(`CRS_REG_VERSION, `CRS_VERSION_VALUE);
    read_register(`CRS_REG_STATUS, 32'h3);
    write_register(`CRS_REG_MAC_LO, OWN_MAC[31:0]);
    write_register(`CRS_REG_MAC_HI, {16'd0, OWN_MAC[47:32]});
    write_register(`CRS_REG_TICK, 32'd200);
    write_register(`CRS_REG_SUP_INTERVAL, 32'd2);
    write_register(`CRS_REG_REBOOT, 32'd0);
    write_register(`CRS_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    read_register(`CRS_REG_STATUS, 32'h1);
    read_register(`CRS_REG_MAC_LO, OWN_MAC[31:0]);

    // Frames from the interlink and the host
    for (frame = 0; frame < FRAMES; frame = frame + 1) begin
      send_frame(2, PROXY_MAC | frame[7:0], FRAME_BYTES + frame);
      send_frame(3, OWN_MAC, FRAME_BYTES + 2 * frame);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    first_beats = beats;

    // Second reset, in the middle of an interlink frame
    fork
      send_frame(2, PROXY_MAC, 200);
      begin
        repeat (60) @(posedge clk);
        reset_design();
      end
    join
    repeat (SETTLE_CYCLES) @(posedge clk);
    read_register(`CRS_REG_STATUS, 32'h3);
    read_register(`CRS_REG_MAC_LO, 32'd0);
    write_register(`CRS_REG_REBOOT, 32'd0);
    for (frame = 0; frame < FRAMES / 2; frame = frame + 1) begin
      send_frame(2, PROXY_MAC | frame[7:0], FRAME_BYTES);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);

    $display("%0d cycles, %0d beats (%0d before the second reset), %0d reads, %0d errors", cycle,
             beats, first_beats, reads, errors);
    if (errors == 0 && first_beats > FRAMES * FRAME_BYTES && beats > first_beats + 4 * FRAME_BYTES)
      $display("TEST PASSED gates_redbox");
    else $display("TEST FAILED gates_redbox");
    $finish;
  end

endmodule
