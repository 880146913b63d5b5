module rules_wrap (
    input  wire [ 1:0] port,
    input  wire [15:0] flags,
    output wire [15:0] all_out,
    output wire [ 3:0] reason_out
);
  wire [2:0] dirs;
  wire [3:0] mask;
  wire [3:0] reason;
  wire [7:0] ev;
  wire       no_target;
  crs_lookup_rules u_rules (
      .port(port),
      .hsr(flags[0]),
      .sup(flags[1]),
      .mcast(flags[2]),
      .net_match(flags[3]),
      .da_own(flags[4]),
      .sa_own(flags[5]),
      .da_proxy(flags[6]),
      .sa_proxy(flags[7]),
      .sa_provisional(flags[8]),
      .da_node(flags[9]),
      .sa_node(flags[10]),
      .learned(flags[11]),
      .ring_on(flags[12]),
      .redbox_on(flags[13]),
      .reboot(flags[14]),
      .dirs(dirs),
      .mask(mask),
      .reason(reason),
      .ev(ev),
      .no_target(no_target)
  );
  // The reason is proved apart from the other outputs, because eqy would otherwise cut the other
  // cones at the reason and take it as a free input.
`ifdef REASON_ONLY
  assign all_out = 16'd0;
  assign reason_out = reason;
`else
  assign all_out = {dirs, mask, ev, no_target};
  assign reason_out = 4'd0;
`endif
endmodule
