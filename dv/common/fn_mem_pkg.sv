// Response queues and fault rules shared by the LPDDR and NMS models
package fn_mem_pkg;
  import fn_axi_pkg::*;

  // Wide enough for the LPDDR and the NMS IDs
  typedef logic [7:0] mem_id_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    resp_e resp;
    bit on_read;
    bit on_write;
    int remaining;
  } error_range_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    bit on_read;
    bit on_write;
  } hold_range_t;

  // One burst that got an error response, in the order they were accepted
  typedef struct {
    longint unsigned number;
    bit is_read;
    mem_id_t id;
    addr_t addr;
    int unsigned beats;
    resp_e resp;
  } error_record_t;

  // Error and hold rules of one memory, shared by its ports
  class fn_mem_rules;
    error_range_t error_ranges[$];
    hold_range_t hold_ranges[$];
    int unsigned error_permille = 0;
    resp_e random_resp = RespSlverr;
    error_record_t error_log[$];
    longint unsigned errors_injected = 0;
    longint unsigned read_bursts = 0;
    longint unsigned write_bursts = 0;

    // Per-burst injection: after skip more read bursts, count read bursts answer resp
    int unsigned next_skip = 0;
    int unsigned next_count = 0;
    resp_e next_resp = RespSlverr;

    // Per-ID injection: after skip more read bursts whose ID equals value under mask, count such
    // bursts answer resp, delay cycles later than the others
    mem_id_t id_value = '0;
    mem_id_t id_mask = '0;
    int unsigned id_skip = 0;
    int unsigned id_count = 0;
    int unsigned id_delay = 0;
    resp_e id_resp = RespSlverr;
    int unsigned extra_latency = 0;

    function void fail_reads_of(mem_id_t value, mem_id_t mask, resp_e resp, int unsigned count,
                                int unsigned skip = 0, int unsigned delay = 0);
      id_value = value;
      id_mask  = mask;
      id_resp  = resp;
      id_count = count;
      id_skip  = skip;
      id_delay = delay;
    endfunction

    // Bursts touching [lo, hi) answer resp, count times (0 for ever)
    function void add_error_range(addr_t lo, addr_t hi, resp_e resp, bit on_read, bit on_write,
                                  int count);
      error_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.resp = resp;
      range.on_read = on_read;
      range.on_write = on_write;
      range.remaining = (count == 0) ? -1 : count;
      error_ranges.push_back(range);
    endfunction

    function void clear_error_ranges();
      error_ranges.delete();
      next_count = 0;
      id_count   = 0;
    endfunction

    function void fail_next_reads(resp_e resp, int unsigned count = 1, int unsigned skip = 0);
      next_resp  = resp;
      next_count = count;
      next_skip  = skip;
    endfunction

    // Bursts touching [lo, hi) get no read data or write response until the range is released
    function void add_hold_range(addr_t lo, addr_t hi, bit on_read, bit on_write);
      hold_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.on_read = on_read;
      range.on_write = on_write;
      hold_ranges.push_back(range);
    endfunction

    function void release_hold_range(addr_t lo, addr_t hi);
      for (int i = hold_ranges.size() - 1; i >= 0; i--) begin
        if (hold_ranges[i].lo == lo && hold_ranges[i].hi == hi) hold_ranges.delete(i);
      end
    endfunction

    function bit held(addr_t addr, longint unsigned bytes, bit is_read);
      addr_t last = addr + bytes;
      foreach (hold_ranges[i]) begin
        if ((is_read ? hold_ranges[i].on_read : hold_ranges[i].on_write) &&
            addr < hold_ranges[i].hi && last > hold_ranges[i].lo) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Response of a newly accepted burst. The random draw comes last and only when enabled, so
    // the deterministic rules leave the random sequence of a run alone.
    function resp_e burst_resp(mem_id_t id, addr_t addr, int unsigned beats,
                               int unsigned beat_bytes, bit is_read);
      addr_t last = addr + beats * beat_bytes;
      resp_e resp = RespOkay;
      bit chosen = 1'b0;
      longint unsigned number = is_read ? read_bursts : write_bursts;
      extra_latency = 0;
      if (is_read) read_bursts++;
      else write_bursts++;
      if (is_read && next_count != 0) begin
        if (next_skip != 0) begin
          next_skip--;
        end else begin
          next_count--;
          resp   = next_resp;
          chosen = 1'b1;
        end
      end
      if (!chosen && is_read && id_count != 0 && (id & id_mask) == (id_value & id_mask)) begin
        if (id_skip != 0) begin
          id_skip--;
        end else begin
          id_count--;
          resp = id_resp;
          extra_latency = id_delay;
          chosen = 1'b1;
        end
      end
      if (!chosen) begin
        foreach (error_ranges[i]) begin
          if ((is_read ? error_ranges[i].on_read : error_ranges[i].on_write) &&
              error_ranges[i].remaining != 0 && addr < error_ranges[i].hi &&
              last > error_ranges[i].lo) begin
            if (error_ranges[i].remaining > 0) error_ranges[i].remaining--;
            resp   = error_ranges[i].resp;
            chosen = 1'b1;
            break;
          end
        end
      end
      if (!chosen && error_permille != 0 && $urandom_range(999) < error_permille) begin
        resp = random_resp;
      end
      if (resp != RespOkay) begin
        error_record_t record;
        record.number = number;
        record.is_read = is_read;
        record.id = id;
        record.addr = addr;
        record.beats = beats;
        record.resp = resp;
        error_log.push_back(record);
        errors_injected++;
      end
      return resp;
    endfunction
  endclass

  typedef struct {
    longint unsigned serial;
    mem_id_t id;
    addr_t addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    resp_e resp;
    bit held;
  } rd_burst_t;

  // Outstanding read bursts of one port and the choice of the next R beat
  class fn_rd_queue;
    fn_mem_rules rules;
    int unsigned beat_bytes;
    bit interleave = 1'b1;
    bit reorder = 1'b1;
    rd_burst_t bursts[$];
    bit id_busy[mem_id_t];
    longint unsigned serial = 0;
    longint unsigned shown = 0;
    int unsigned hold_count = 0;

    function new(int unsigned beat_bytes, fn_mem_rules rules);
      this.beat_bytes = beat_bytes;
      this.rules = rules;
    endfunction

    function int unsigned size();
      return bursts.size();
    endfunction

    function bit busy(mem_id_t id);
      return id_busy.exists(id) && id_busy[id];
    endfunction

    // The next count bursts accepted are held until release_held
    function void hold_next(int unsigned count);
      hold_count = count;
    endfunction

    function void release_held();
      hold_count = 0;
      foreach (bursts[i]) bursts[i].held = 1'b0;
    endfunction

    function int unsigned held_bursts();
      int unsigned count = 0;
      foreach (bursts[i]) if (bursts[i].held) count++;
      return count;
    endfunction

    // Bursts that start in [lo, hi), are held by a hold range and have sent no beat yet answer
    // resp instead of what they were given when accepted; returns how many changed
    function int unsigned fail_held(addr_t lo, addr_t hi, resp_e resp);
      int unsigned count = 0;
      foreach (bursts[i]) begin
        if (bursts[i].sent == 0 && bursts[i].resp == RespOkay && bursts[i].addr >= lo &&
            bursts[i].addr < hi && rules.held(
                bursts[i].addr, bursts[i].beats * beat_bytes, 1'b1
            )) begin
          bursts[i].resp = resp;
          rules.errors_injected++;
          count++;
        end
      end
      return count;
    endfunction

    function rd_burst_t accept(mem_id_t id, addr_t addr, int unsigned beats,
                               longint unsigned ready_at);
      rd_burst_t burst;
      burst.serial = ++serial;
      burst.id = id;
      burst.addr = addr;
      burst.beats = beats;
      burst.sent = 0;
      burst.resp = rules.burst_resp(id, addr, beats, beat_bytes, 1'b1);
      burst.ready_at = ready_at + rules.extra_latency;
      burst.held = hold_count != 0;
      if (hold_count != 0) hold_count--;
      bursts.push_back(burst);
      id_busy[id] = 1'b1;
      return burst;
    endfunction

    function bit blocked(int index, longint unsigned cycle);
      return bursts[index].held || bursts[index].ready_at > cycle ||
          rules.held(bursts[index].addr, bursts[index].beats * beat_bytes, 1'b1);
    endfunction

    // Index of the burst whose next beat goes out, or -1. Beats of one ID keep their order, and
    // without interleaving a started burst runs to its end.
    function int pick(longint unsigned cycle);
      int candidates[$];
      bit continuing = 1'b0;
      if (!interleave) begin
        foreach (bursts[i]) begin
          if (bursts[i].sent != 0) begin
            if (!bursts[i].held && !rules.held(bursts[i].addr, bursts[i].beats * beat_bytes, 1'b1))
              candidates.push_back(i);
            continuing = 1'b1;
            break;
          end
        end
      end
      if (!continuing) begin
        foreach (bursts[i]) begin
          bit older_same_id = 1'b0;
          if (blocked(i, cycle)) begin
            if (!reorder) break;
            continue;
          end
          for (int j = 0; j < i; j++) begin
            if (bursts[j].id == bursts[i].id) older_same_id = 1'b1;
          end
          if (!older_same_id) candidates.push_back(i);
          if (!reorder) break;
        end
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    // Marks the picked burst's next beat as the one on the bus; returns its address
    function addr_t show(int index);
      shown = bursts[index].serial;
      return bursts[index].addr + bursts[index].sent * beat_bytes;
    endfunction

    function bit last_beat(int index);
      return bursts[index].sent + 1 == bursts[index].beats;
    endfunction

    // R handshake of the beat on the bus
    function void taken();
      foreach (bursts[i]) begin
        if (bursts[i].serial == shown) begin
          bursts[i].sent++;
          if (bursts[i].sent == bursts[i].beats) begin
            id_busy[bursts[i].id] = 1'b0;
            bursts.delete(i);
          end
          break;
        end
      end
    endfunction

    function void clear();
      bursts.delete();
      id_busy.delete();
      hold_count = 0;
    endfunction
  endclass

endpackage
