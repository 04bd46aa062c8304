// Port history for the latency rule

class alf_port_mon;
  axi_vif_t axi;
  stream_vif_t stream;

  // Running totals per cycle, index = cycle - first_cycle
  longint first_cycle = -1;
  int unsigned held_sum[$];
  int unsigned ready_sum[$];
  int unsigned bit_ready_sum[$];
  int unsigned held_total;
  int unsigned ready_total;
  int unsigned bit_ready_total;

  // First cycle each completion record write was offered, by record address
  longint cpl_offer[longint unsigned];
  bit aw_waiting;
  bit ar_waiting;

  // First cycles of the HARQ header read and write offers, by buffer address
  longint header_offer[longint unsigned][$];

  // Beats of late packets within their planned length, which restart the timer of the oldest
  // request, in cycle order
  longint late_llr_beats[$];
  longint late_bit_beats[$];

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

  function int unsigned ready_at(int index, bit bit_stream);
    return bit_stream ? bit_ready_sum[index] : ready_sum[index];
  endfunction

  // Cycle in which the LLR stream, or the bit stream, has been ready for the given number of
  // cycles after start, or -1
  function longint ready_deadline(longint start, int cycles, bit bit_stream = 1'b0);
    int low;
    int high;
    int unsigned target;
    int last = ready_sum.size() - 1;
    if (first_cycle < 0 || start - first_cycle > last) return -1;
    target = ready_at(index_of(start), bit_stream) + cycles;
    if (ready_at(last, bit_stream) < target) return -1;
    low  = index_of(start);
    high = last;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (ready_at(middle, bit_stream) >= target) high = middle;
      else low = middle + 1;
    end
    return first_cycle + longint'(low);
  endfunction

  // Timeout of a request whose count starts after start, with every beat of a late packet up to
  // its deadline starting the count again, or -1
  function longint timer_deadline(longint start, int cycles, bit bit_stream = 1'b0);
    longint deadline = ready_deadline(start, cycles, bit_stream);
    int count = bit_stream ? late_bit_beats.size() : late_llr_beats.size();
    int low = 0;
    int high = count;

    // Find the first late beat after start
    while (low < high) begin
      int middle = (low + high) / 2;
      if ((bit_stream ? late_bit_beats[middle] : late_llr_beats[middle]) > start) high = middle;
      else low = middle + 1;
    end
    for (int i = low; i < count && deadline >= 0; i++) begin
      longint beat = bit_stream ? late_bit_beats[i] : late_llr_beats[i];
      if (beat > deadline) break;
      deadline = ready_deadline(beat, cycles, bit_stream);
    end
    return deadline;
  endfunction

  function void late_beat(bit bit_stream);
    if (bit_stream) late_bit_beats.push_back(longint'(now_cycle));
    else late_llr_beats.push_back(longint'(now_cycle));
  endfunction

  // Take the first offer at a buffer address from the given cycle on, or -1
  function longint claim_header_offer(longint unsigned addr, longint from);
    if (!header_offer.exists(addr)) return -1;
    foreach (header_offer[addr][i])
      if (header_offer[addr][i] >= from) begin
        longint cycle = header_offer[addr][i];
        header_offer[addr].delete(i);
        return cycle;
      end
    return -1;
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
      if (axi.rst_n && stream.bit_tready) bit_ready_total++;
      held_sum.push_back(held_total);
      ready_sum.push_back(ready_total);
      bit_ready_sum.push_back(bit_ready_total);

      // Record writes, timed from the first cycle of their address offer
      if (axi.rst_n && axi.awvalid && !aw_waiting && axi.awid == ALF_AXI_ID_CPL)
        for (int beat = 0; beat <= int'(axi.awlen); beat++)
          cpl_offer[axi.awaddr + 64 * longint'(beat)] = longint'(now_cycle);
      if (axi.rst_n && axi.awvalid && !aw_waiting && axi.awid == ALF_AXI_ID_HARQ_WR &&
          axi.awaddr % 64 == 0)
        header_offer[axi.awaddr].push_back(longint'(now_cycle));
      if (axi.rst_n && axi.arvalid && !ar_waiting && axi.arid == ALF_AXI_ID_HARQ_RD)
        header_offer[axi.araddr].push_back(longint'(now_cycle));
      aw_waiting = axi.rst_n && axi.awvalid && !axi.awready;
      ar_waiting = axi.rst_n && axi.arvalid && !axi.arready;
    end
  endtask
endclass
