// HARQ buffer access checks

class alf_sb_harq extends alf_scoreboard;
  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    bit armed;
    int users;
    int format;
  } region_t;

  region_t dst_regions[$];
  longint header_cycle[int unsigned];
  int unsigned armed_tag[longint unsigned];
  region_t src_regions[$];
  int harq_reads;
  int harq_writes;
  int undefined_writes;

  // Keep a destination that its store job still writes when a later job names it
  bit keep_busy_dst;

  // VALID bit of every header write of each destination, in memory order
  int dst_header_valid[longint unsigned][$];
  longint first_harq_write = -1;

  function new(alf_axi_mem mem, int lanes, int engines);
    super.new(mem, lanes, engines);
  endfunction

  // A destination is armed until its first write, which must be the header with VALID clear and
  // the job's FORMAT, and the cycle of that write is kept for the job
  function void add_dst(longint unsigned base, int k, int unsigned tag, int format = 0);
    region_t r;
    armed_tag[base] = tag;
    r.base   = base;
    r.bytes  = k > 0 ? harq_buffer_bytes(k, format) : 64;
    r.armed  = 1'b1;
    r.users  = 1;
    r.format = format;
    foreach (dst_regions[i]) begin
      if (dst_regions[i].base == base) begin
        if (keep_busy_dst && dst_regions[i].users > 0 && !dst_regions[i].armed) return;
        dst_regions[i] = r;
        return;
      end
    end
    dst_regions.push_back(r);
  endfunction

  // A source is read in the format of its header, and a header that names no format is read alone
  function void add_src(longint unsigned base, int k, int format = 0);
    region_t r;
    foreach (src_regions[i])
      if (src_regions[i].base == base) begin
        src_regions[i].users++;
        return;
      end
    r.base   = base;
    r.bytes  = format > 1 ? 64 : harq_buffer_bytes(k, format);
    r.armed  = 1'b0;
    r.users  = 1;
    r.format = format;
    src_regions.push_back(r);
  endfunction

  // A buffer whose last job has completed is no longer read or written. The record comes
  // after every HARQ access of its job, so a later access belongs to no job.
  virtual function void job_retired(alf_job job);
    if (job.harq_combine)
      foreach (src_regions[i])
        if (src_regions[i].base == job.harq_src && src_regions[i].users > 0)
          src_regions[i].users--;
    if (job.harq_store && armed_tag.exists(job.harq_dst) && armed_tag[job.harq_dst] == job.tag)
      foreach (dst_regions[i])
        if (dst_regions[i].base == job.harq_dst) dst_regions[i].users = 0;
  endfunction

  function void forget_regions();
    dst_regions.delete();
    src_regions.delete();
  endfunction

  virtual function void on_write(longint unsigned addr, bit [511:0] data, bit [63:0] strb, int id);
    if (strb != '0 && in_undefined_buffer(addr)) begin
      undefined_writes++;
      return;
    end
    foreach (dst_regions[i]) begin
      if (addr >= dst_regions[i].base && addr < dst_regions[i].base + dst_regions[i].bytes) begin
        bit packer = id >= 2 && id < 2 + engines;
        harq_writes++;
        if (first_harq_write < 0) first_harq_write = longint'(now_cycle);
        if (addr == dst_regions[i].base && strb != '0)
          dst_header_valid[addr].push_back(int'(data[0]));
        if (id != ALF_AXI_ID_HARQ_WR && !(packer && addr == dst_regions[i].base))
          alf_log::fail($sformatf("HARQ buffer 0x%0h written at 0x%0h with ID %0d",
                                  dst_regions[i].base, addr, id));
        if (dst_regions[i].users == 0)
          alf_log::fail($sformatf(
                        "HARQ buffer 0x%0h written at 0x%0h with ID %0d after its job completed",
                        dst_regions[i].base,
                        addr,
                        id
                        ));
        if (dst_regions[i].armed && strb != '0) begin
          bit [511:0] invalid_header = '0;
          invalid_header[8*HARQ_HDR_FORMAT+:2] = 2'(dst_regions[i].format);
          if (addr != dst_regions[i].base || data != invalid_header || strb != '1)
            alf_log::fail($sformatf(
                          "first write to HARQ buffer 0x%0h is at 0x%0h, not an invalid header of FORMAT %0d",
                          dst_regions[i].base,
                          addr,
                          dst_regions[i].format
                          ));
          dst_regions[i].armed = 1'b0;
          header_cycle[armed_tag[dst_regions[i].base]] = longint'(now_cycle);
        end
        return;
      end
    end
    super.on_write(addr, data, strb, id);
  endfunction

  virtual function void on_read(longint unsigned addr, int id);
    foreach (src_regions[i]) begin
      if (addr >= src_regions[i].base && addr < src_regions[i].base + src_regions[i].bytes) begin
        harq_reads++;
        if (id != ALF_AXI_ID_HARQ_RD)
          alf_log::fail($sformatf("HARQ buffer 0x%0h read with ID %0d", src_regions[i].base, id));
        if (src_regions[i].users == 0)
          alf_log::fail($sformatf("HARQ source 0x%0h read at 0x%0h after its jobs completed",
                                  src_regions[i].base, addr));
        return;
      end
    end
    super.on_read(addr, id);
  endfunction
endclass
