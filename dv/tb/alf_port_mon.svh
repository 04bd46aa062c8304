// Port history for the latency rule

class alf_port_mon;
  axi_vif_t axi;
  stream_vif_t stream;

  // Running totals per cycle, index = cycle - first_cycle
  longint first_cycle = -1;
  int unsigned held_sum[$];
  int unsigned ready_sum[$];
  int unsigned held_total;
  int unsigned ready_total;

  // First cycle each completion record write was offered, by record address
  longint cpl_offer[longint unsigned];
  bit aw_waiting;

  function new(axi_vif_t axi, stream_vif_t stream);
    this.axi = axi;
    this.stream = stream;
  endfunction

  function int index_of(longint cycle);
    longint index = cycle - first_cycle;
    if (index < 0) return 0;
    if (index >= held_sum.size()) return held_sum.size() - 1;
    return int'(index);
  endfunction

  // Cycles after start, up to and including stop, in which the environment held an offer
  function int held_between(longint start, longint stop);
    if (first_cycle < 0 || stop <= start) return 0;
    return int'(held_sum[index_of(stop)] - held_sum[index_of(start)]);
  endfunction

  // Cycle in which the stream has been ready for the given number of cycles after start, or -1
  function longint ready_deadline(longint start, int cycles);
    int low;
    int high;
    int unsigned target;
    if (first_cycle < 0 || start - first_cycle >= ready_sum.size()) return -1;
    target = ready_sum[index_of(start)] + cycles;
    if (ready_sum[ready_sum.size()-1] < target) return -1;
    low  = index_of(start);
    high = ready_sum.size() - 1;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (ready_sum[middle] >= target) high = middle;
      else low = middle + 1;
    end
    return first_cycle + longint'(low);
  endfunction

  task run();
    forever begin
      @(posedge axi.clk);
      if (first_cycle < 0) first_cycle = longint'(now_cycle);

      // Offers held by the environment
      if (axi.rst_n && ((axi.awvalid && !axi.awready) || (axi.wvalid && !axi.wready) ||
                        (axi.arvalid && !axi.arready) || (stream.cod_tvalid && !stream.cod_tready)))
        held_total++;
      if (axi.rst_n && stream.llr_tready) ready_total++;
      held_sum.push_back(held_total);
      ready_sum.push_back(ready_total);

      // Record writes, timed from the first cycle of their address offer
      if (axi.rst_n && axi.awvalid && !aw_waiting && axi.awid == ALF_AXI_ID_CPL)
        for (int beat = 0; beat <= int'(axi.awlen); beat++)
          cpl_offer[axi.awaddr + 64 * longint'(beat)] = longint'(now_cycle);
      aw_waiting = axi.rst_n && axi.awvalid && !axi.awready;
    end
  endtask
endclass
