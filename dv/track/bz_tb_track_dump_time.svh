// Dump cycle of the tracking bench, against the partial-sum record it ends in

localparam int DumpDelayFirst = 20;
localparam int DumpDelayStep = 8;

longint record_cycle[NumChannels];
longint dump_time_checks = 0;
int     dump_delay_seen[int];

// A channel's records are a round apart, so the latest one is the dump's own
always @(posedge core_clk) begin
  if (!core_rst_n) begin
    foreach (record_cycle[c]) record_cycle[c] = -1;
  end else begin
    if (dump_valid) begin
      automatic int channel = int'(dump.channel);
      automatic longint expected = DumpDelayFirst + DumpDelayStep * (channel / SlotsPerRound);
      if (record_cycle[channel] < 0) begin
        fail($sformatf("dump ch%0d with no partial-sum record of its channel since reset",
                       channel));
      end else begin
        automatic longint delay = cycle - record_cycle[channel];
        dump_delay_seen[int'(delay)]++;
        if (delay != expected)
          fail($sformatf("dump ch%0d left %0d cycles after its partial-sum record, expected %0d",
                         channel, delay, expected));
      end
      dump_time_checks++;
    end

    for (int s = 0; s < NumSlices; s++) begin
      if (psum_valid[s]) record_cycle[int'(psum[s].channel)] = cycle;
    end
  end
end

final begin
  automatic string delays = "";
  foreach (dump_delay_seen[delay]) delays = {delays, $sformatf(" %0d (%0d)", delay, dump_delay_seen[delay])};
  $display("dump cycle checked at %0d dumps, cycles after the record:%s", dump_time_checks, delays);
end
