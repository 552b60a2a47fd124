#include "axi_mem.h"

#include <algorithm>

#include "Vbxw_top.h"
#include "log.h"

namespace {

constexpr int kBurstIncr = 1;
constexpr int kRespOkay = 0;

int log2_int(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

const int kBusSize = log2_int(kAxiBytes);

uint64_t read_le(const uint8_t* bytes, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; i++) value |= uint64_t{bytes[i]} << (8 * i);
  return value;
}

int64_t sign_extend(uint64_t value, int bytes) {
  if (bytes >= 8) return static_cast<int64_t>(value);
  int shift = 64 - 8 * bytes;
  return static_cast<int64_t>(value << shift) >> shift;
}

}  // namespace

AxiMemory::AxiMemory(Rng& rng, uint64_t pattern_seed) : rng_(rng), pattern_seed_(pattern_seed) {}

uint8_t AxiMemory::pattern_byte(uint64_t addr) const {
  return static_cast<uint8_t>(mix64((addr >> 3) ^ pattern_seed_) >> (8 * (addr & 7)));
}

uint8_t AxiMemory::read_byte(uint64_t addr) const {
  auto found = lines_.find(line_of(addr));
  if (found == lines_.end()) return pattern_byte(addr);
  return found->second[addr & (kLineBytes - 1)];
}

void AxiMemory::write_byte(uint64_t addr, uint8_t value) {
  uint64_t line = line_of(addr);
  auto found = lines_.find(line);
  if (found == lines_.end()) {
    std::array<uint8_t, kLineBytes> image;
    for (int i = 0; i < kLineBytes; i++) image[i] = pattern_byte(line * kLineBytes + i);
    found = lines_.emplace(line, image).first;
  }
  found->second[addr & (kLineBytes - 1)] = value;
}

std::array<uint8_t, kLineBytes> AxiMemory::line_image(uint64_t line) const {
  std::array<uint8_t, kLineBytes> image;
  for (int i = 0; i < kLineBytes; i++) image[i] = read_byte(line * kLineBytes + i);
  return image;
}

uint64_t AxiMemory::first_ar(uint64_t line, uint64_t after) const {
  for (const Event& event : ar_log)
    if (event.line == line && event.cycle >= after) return event.cycle;
  return 0;
}

uint64_t AxiMemory::last_beat(uint64_t line, uint64_t after) const {
  for (const Event& event : r_last_log)
    if (event.line == line && event.cycle >= after) return event.cycle;
  return 0;
}

int AxiMemory::pending_read_errors() const {
  int count = 0;
  for (auto& entry : read_errors_) count += static_cast<int>(entry.second.size());
  return count;
}

int AxiMemory::pending_write_errors() const {
  int count = 0;
  for (auto& entry : write_errors_) count += static_cast<int>(entry.second.size());
  return count;
}

int AxiMemory::take_error(std::map<uint64_t, std::vector<int>>& errors, uint64_t line) {
  auto found = errors.find(line);
  if (found == errors.end()) return kRespOkay;
  int resp = found->second.front();
  found->second.erase(found->second.begin());
  if (found->second.empty()) errors.erase(found);
  return resp;
}

int AxiMemory::beats_left(uint64_t line) const {
  int count = 0;
  for (auto& entry : reads_)
    if (!entry.second.atomic && line_of(entry.second.addr) == line)
      count += entry.second.beats - entry.second.sent;
  return count;
}

int AxiMemory::check_beat_counts() const {
  for (auto& entry : beats_by_id) {
    const BeatCount& count = entry.second;
    if (count.offered != count.taken || count.taken != count.owed)
      ERROR("axi: id %d owed %llu R beats, %llu presented and %llu taken", entry.first,
            (unsigned long long)count.owed, (unsigned long long)count.offered, (unsigned long long)count.taken);
  }
  return static_cast<int>(beats_by_id.size());
}

bool AxiMemory::idle() const {
  return reads_.empty() && aw_queue_.empty() && w_queue_.empty() && b_pending_.empty() &&
         !r_valid_ && !b_valid_;
}

void AxiMemory::reset() {
  reads_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  b_pending_.clear();
  line_busy_.clear();
  r_valid_ = false;
  b_valid_ = false;
  r_burst_id_ = -1;
  r_waited_ = false;
  fill_backed_up_ = false;
  beats_by_id.clear();
  last_ar_ = Held{};
  last_aw_ = Held{};
  last_w_ = Held{};
  held_lines_.clear();
}

void AxiMemory::pick_r_beat(uint64_t cycle) {
  if (r_valid_) return;
  if (rng_.chance(settings.r_idle)) return;
  std::vector<int> candidates;
  for (auto& entry : reads_) {
    const ReadBurst& burst = entry.second;
    if (burst.ready_cycle > cycle || burst.sent >= burst.beats) continue;
    if (burst.atomic && settings.atomic_behind_refusal > 0 && !fill_backed_up_ &&
        cycle < burst.ready_cycle + static_cast<uint64_t>(settings.atomic_behind_refusal))
      continue;
    if (!burst.atomic && held_lines_.count(line_of(burst.addr)) && burst.sent == burst.beats - 1)
      continue;
    candidates.push_back(entry.first);
  }
  if (candidates.empty()) return;
  int id = candidates[rng_.range(0, static_cast<int64_t>(candidates.size()) - 1)];
  if (!settings.interleave && r_burst_id_ >= 0 && reads_.count(r_burst_id_)) {
    const ReadBurst& current = reads_.at(r_burst_id_);
    if (current.ready_cycle <= cycle && current.sent < current.beats) id = r_burst_id_;
  }
  if (settings.atomic_behind_refusal > 0 && fill_backed_up_) {
    std::vector<int> atomics;
    for (int candidate : candidates)
      if (reads_.at(candidate).atomic) atomics.push_back(candidate);
    if (!atomics.empty()) {
      id = atomics[rng_.range(0, static_cast<int64_t>(atomics.size()) - 1)];
      atomic_behind_refusal_picks++;
    }
  }
  ReadBurst& burst = reads_.at(id);
  Beat beat;
  beat.id = id;
  beat.resp = burst.error_beat < 0 || burst.error_beat == burst.sent ? burst.resp : kRespOkay;
  beat.last = burst.sent == burst.beats - 1;
  if (burst.atomic) {
    beat.data = burst.atomic_data;
  } else {
    uint64_t base = burst.addr + static_cast<uint64_t>(burst.sent) * kAxiBytes;
    for (int lane = 0; lane < kAxiBytes; lane++) beat.data.set(8 * lane, 8, read_byte(base + lane));
  }
  r_beat_ = beat;
  r_valid_ = true;
  r_burst_id_ = id;
  r_waited_ = false;
  beats_by_id[id].offered++;
}

void AxiMemory::drive(Vbxw_top* top, uint64_t cycle) {
  ar_ready_ = rng_.chance(settings.ar_ready);
  aw_ready_ = rng_.chance(settings.aw_ready);
  w_ready_ = rng_.chance(settings.w_ready);
  pick_r_beat(cycle);

  if (!b_valid_) {
    int chosen = -1;
    for (size_t i = 0; i < b_pending_.size(); i++) {
      if (b_pending_[i].ready_cycle > cycle) continue;
      bool older_same_id = false;
      for (size_t j = 0; j < i; j++)
        if (b_pending_[j].id == b_pending_[i].id) older_same_id = true;
      if (older_same_id) continue;
      if (chosen < 0 || rng_.chance(0.5)) chosen = static_cast<int>(i);
    }
    if (chosen >= 0) {
      b_current_ = b_pending_[chosen];
      b_pending_.erase(b_pending_.begin() + chosen);
      b_valid_ = true;
    }
  }

  top->axi_arready_i = ar_ready_;
  top->axi_awready_i = aw_ready_;
  top->axi_wready_i = w_ready_;
  top->axi_rvalid_i = r_valid_;
  top->axi_rid_i = r_valid_ ? r_beat_.id : 0;
  to_port(r_valid_ ? r_beat_.data : Bits{}, top->axi_rdata_i);
  top->axi_rresp_i = r_valid_ ? r_beat_.resp : 0;
  top->axi_rlast_i = r_valid_ && r_beat_.last;
  top->axi_bvalid_i = b_valid_;
  top->axi_bid_i = b_valid_ ? b_current_.id : 0;
  top->axi_bresp_i = b_valid_ ? b_current_.resp : 0;
}

void AxiMemory::line_release(uint64_t line) {
  auto found = line_busy_.find(line);
  if (found != line_busy_.end() && --found->second <= 0) line_busy_.erase(found);
}

void AxiMemory::check_ar(int id, uint64_t addr, int len, int size, int burst, int cache, int prot) {
  if (burst != kBurstIncr) ERROR("axi: AR burst type %d, expected INCR", burst);
  if (size != kBusSize) ERROR("axi: AR size %d, expected %d", size, kBusSize);
  if (len != kBeatsPerLine - 1) ERROR("axi: AR len %d, expected %d", len, kBeatsPerLine - 1);
  if (cache != 3 || prot != 0) ERROR("axi: ARCACHE %d ARPROT %d, expected 3 and 0", cache, prot);
  if (addr % kLineBytes) ERROR("axi: AR address %llx not line aligned", (unsigned long long)addr);
  if (id >= kCfg.mshrs) ERROR("axi: ARID %d beyond the MSHR range", id);
  if (reads_.count(id)) ERROR("axi: ARID %d reused while its previous read is outstanding", id);
  uint64_t line = line_of(addr);
  if (line_busy_.count(line))
    ERROR("axi: read of line %llx while another transaction of the line is outstanding",
          (unsigned long long)line);
}

void AxiMemory::check_aw(const WriteBurst& burst) {
  uint64_t line = line_of(burst.addr);
  if (burst.cache != 3 || burst.prot != 0)
    ERROR("axi: AWCACHE %d AWPROT %d, expected 3 and 0", burst.cache, burst.prot);
  if (burst.atop == 0) {
    if (burst.burst != kBurstIncr) ERROR("axi: AW burst type %d, expected INCR", burst.burst);
    if (burst.size != kBusSize) ERROR("axi: AW size %d, expected %d", burst.size, kBusSize);
    bool writeback = burst.len == kBeatsPerLine - 1 && burst.addr % kLineBytes == 0;
    bool writethrough = burst.len == kSectorBytes / kAxiBytes - 1 && burst.addr % kSectorBytes == 0;
    if (!writeback && !writethrough)
      ERROR("axi: AW at %llx len %d is neither a line write-back nor a sector write-through",
            (unsigned long long)burst.addr, burst.len);
    if (writeback)
      writeback_bursts++;
    else
      writethrough_bursts++;
    if (burst.id >= kCfg.trackers) ERROR("axi: AWID %d beyond the write tracker range", burst.id);
  } else {
    int type = burst.atop >> 4;
    bool compare = burst.atop == 0x31;
    bool swap = burst.atop == 0x30;
    if (!(type == 2 || compare || swap)) ERROR("axi: AWATOP %#x is not one the slice sends", burst.atop);
    if (type == 2 && (burst.atop & 8)) ERROR("axi: big-endian atomic AWATOP %#x", burst.atop);
    if (burst.len != 0) ERROR("axi: atomic with AWLEN %d", burst.len);
    int bytes = 1 << burst.size;
    if (compare ? (burst.size < 3 || burst.size > 4) : (burst.size < 2 || burst.size > 3))
      ERROR("axi: atomic AWATOP %#x with AWSIZE %d", burst.atop, burst.size);
    int operand = compare ? bytes / 2 : bytes;
    if (burst.addr % operand) ERROR("axi: atomic address %llx misaligned", (unsigned long long)burst.addr);
    int expected_burst = compare && (burst.addr % bytes) ? 2 : kBurstIncr;
    if (burst.burst != expected_burst)
      ERROR("axi: atomic AWATOP %#x at %llx with AWBURST %d, expected %d", burst.atop,
            (unsigned long long)burst.addr, burst.burst, expected_burst);
    if (burst.id < 128 || burst.id >= 128 + kCfg.mshrs)
      ERROR("axi: atomic AWID %d is not 128 plus an MSHR index", burst.id);
    if (reads_.count(burst.id)) ERROR("axi: atomic AWID %d while its previous atomic is outstanding", burst.id);
    atomic_count++;
  }
  if (line_busy_.count(line))
    ERROR("axi: write to line %llx while another transaction of the line is outstanding",
          (unsigned long long)line);
}

bool AxiMemory::strobe(const WBeat& beat, int lane) const {
  return lane < 32 ? ((beat.strb_low >> lane) & 1u) : ((beat.strb_high >> (lane - 32)) & 1u);
}

void AxiMemory::perform_write(const WriteBurst& burst, const std::vector<WBeat>& beats,
                              uint64_t cycle) {
  uint64_t line = line_of(burst.addr);
  int resp = take_error(write_errors_, line);
  if (resp != kRespOkay) write_error_count++;
  if (resp == kRespOkay) {
    for (size_t index = 0; index < beats.size(); index++) {
      uint64_t base = burst.addr + index * kAxiBytes;
      for (int lane = 0; lane < kAxiBytes; lane++)
        if (strobe(beats[index], lane))
          write_byte(base + lane, static_cast<uint8_t>(beats[index].data.get(8 * lane, 8)));
    }
  }
  write_lines.push_back(line);
  bool writeback = burst.len == kBeatsPerLine - 1 && burst.addr % kLineBytes == 0;
  b_pending_.push_back({burst.id, resp,
                        cycle + rng_.range(settings.min_b_latency, settings.max_b_latency), line,
                        writeback});
}

void AxiMemory::perform_atomic(const WriteBurst& burst, const WBeat& beat, uint64_t cycle) {
  uint64_t line = line_of(burst.addr);
  int resp = take_error(write_errors_, line);
  if (resp != kRespOkay) write_error_count++;
  bool compare = burst.atop == 0x31;
  bool swap = burst.atop == 0x30;
  int total = 1 << burst.size;
  int bytes = compare ? total / 2 : total;
  uint64_t addr = burst.addr;
  int lane = static_cast<int>(addr % kAxiBytes);
  uint8_t old_bytes[8];
  uint8_t operand_bytes[8];
  uint8_t swap_bytes[8];
  for (int i = 0; i < bytes; i++) {
    old_bytes[i] = read_byte(addr + i);
    operand_bytes[i] = static_cast<uint8_t>(beat.data.get(8 * (lane + i), 8));
  }
  if (compare) {
    int other = static_cast<int>((addr ^ static_cast<uint64_t>(bytes)) % kAxiBytes);
    for (int i = 0; i < bytes; i++) swap_bytes[i] = static_cast<uint8_t>(beat.data.get(8 * (other + i), 8));
  }
  for (int i = 0; i < kAxiBytes; i++) {
    if (compare) break;
    bool expected = i >= lane && i < lane + bytes;
    if (strobe(beat, i) != expected) {
      ERROR("axi: atomic AWATOP %#x at %llx has WSTRB lane %d %s", burst.atop,
            (unsigned long long)addr, i, expected ? "clear" : "set");
      break;
    }
  }
  uint64_t old_value = read_le(old_bytes, bytes);
  uint64_t operand = read_le(operand_bytes, bytes);
  uint64_t width_mask = bytes == 8 ? ~uint64_t{0} : ((uint64_t{1} << (8 * bytes)) - 1);
  uint64_t new_value = old_value;
  if (swap) {
    new_value = operand;
  } else if (compare) {
    if (old_value == operand) new_value = read_le(swap_bytes, bytes);
  } else {
    int64_t old_signed = sign_extend(old_value, bytes);
    int64_t operand_signed = sign_extend(operand, bytes);
    switch (burst.atop & 7) {
      case 0: new_value = old_value + operand; break;
      case 1: new_value = old_value & ~operand; break;
      case 2: new_value = old_value ^ operand; break;
      case 3: new_value = old_value | operand; break;
      case 4: new_value = old_signed > operand_signed ? old_value : operand; break;
      case 5: new_value = old_signed < operand_signed ? old_value : operand; break;
      case 6: new_value = old_value > operand ? old_value : operand; break;
      default: new_value = old_value < operand ? old_value : operand; break;
    }
    if (burst.atop & 8) ERROR("axi: big-endian atomic AWATOP %#x", burst.atop);
  }
  new_value &= width_mask;
  if (resp == kRespOkay)
    for (int i = 0; i < bytes; i++) write_byte(addr + i, static_cast<uint8_t>(new_value >> (8 * i)));

  bool returns_data = (burst.atop >> 4) == 2 || compare || swap;
  if (returns_data) {
    ReadBurst read;
    read.id = burst.id;
    read.addr = addr;
    read.beats = 1;
    read.ready_cycle = cycle + rng_.range(settings.min_b_latency, settings.max_b_latency);
    read.resp = resp;
    read.atomic = true;
    for (int i = 0; i < bytes; i++) read.atomic_data.set(8 * (lane + i), 8, old_bytes[i]);
    reads_[burst.id] = read;
    beats_by_id[burst.id].owed++;
  }
  write_lines.push_back(line);
  b_pending_.push_back({burst.id, resp,
                        cycle + rng_.range(settings.min_b_latency, settings.max_b_latency), line,
                        false});
}

void AxiMemory::complete_writes(uint64_t cycle) {
  while (!aw_queue_.empty()) {
    const WriteBurst& burst = aw_queue_.front();
    size_t last_index = w_queue_.size();
    for (size_t i = 0; i < w_queue_.size(); i++)
      if (w_queue_[i].last) {
        last_index = i;
        break;
      }
    if (last_index == w_queue_.size()) {
      if (static_cast<int>(w_queue_.size()) > burst.len + 1)
        ERROR("axi: W burst for AWID %d runs past AWLEN %d without WLAST", burst.id, burst.len);
      return;
    }
    std::vector<WBeat> beats(w_queue_.begin(), w_queue_.begin() + static_cast<long>(last_index) + 1);
    w_queue_.erase(w_queue_.begin(), w_queue_.begin() + static_cast<long>(last_index) + 1);
    if (static_cast<int>(beats.size()) != burst.len + 1)
      ERROR("axi: WLAST after %zu beats for AWLEN %d", beats.size(), burst.len);
    if (burst.atop)
      perform_atomic(burst, beats.front(), cycle);
    else
      perform_write(burst, beats, cycle);
    aw_queue_.pop_front();
  }
}

void AxiMemory::sample(Vbxw_top* top, uint64_t cycle) {
  // read address
  if (top->axi_arvalid_o) {
    Bits payload;
    payload.set(0, 48, top->axi_araddr_o);
    payload.set(48, 8, top->axi_arid_o);
    payload.set(56, 8, top->axi_arlen_o);
    payload.set(64, 3, top->axi_arsize_o);
    payload.set(67, 2, top->axi_arburst_o);
    if (last_ar_.valid && payload.w != last_ar_.payload.w)
      ERROR("axi: AR payload changed while ARVALID waited for ARREADY");
    last_ar_.valid = !ar_ready_;
    last_ar_.payload = payload;
    if (ar_ready_) {
      int id = top->axi_arid_o;
      uint64_t addr = top->axi_araddr_o;
      check_ar(id, addr, top->axi_arlen_o, top->axi_arsize_o, top->axi_arburst_o, top->axi_arcache_o,
               top->axi_arprot_o);
      line_busy_[line_of(addr)]++;
      ReadBurst burst;
      burst.id = id;
      burst.addr = addr & ~uint64_t{kLineBytes - 1};
      burst.beats = top->axi_arlen_o + 1;
      burst.ready_cycle =
          cycle + (settings.fixed_latency ? settings.latency
                                          : rng_.range(settings.min_latency, settings.max_latency));
      burst.resp = take_error(read_errors_, line_of(addr));
      if (burst.resp != kRespOkay) {
        read_error_count++;
        burst.error_beat = static_cast<int>(rng_.range(-1, burst.beats - 1));
      } else if (rng_.chance(settings.exokay)) {
        burst.resp = 1;
      }
      reads_[id] = burst;
      beats_by_id[id].owed += static_cast<uint64_t>(burst.beats);
      ar_log.push_back({cycle, line_of(addr)});
      ar_count++;
      reads_per_line[line_of(addr)]++;
      max_reads_in_flight = std::max(max_reads_in_flight, static_cast<int>(reads_.size()));
    }
  } else if (last_ar_.valid) {
    ERROR("axi: ARVALID dropped before ARREADY");
    last_ar_.valid = false;
  }

  // write address
  if (top->axi_awvalid_o) {
    Bits payload;
    payload.set(0, 48, top->axi_awaddr_o);
    payload.set(48, 8, top->axi_awid_o);
    payload.set(56, 8, top->axi_awlen_o);
    payload.set(64, 3, top->axi_awsize_o);
    payload.set(67, 2, top->axi_awburst_o);
    payload.set(69, 6, top->axi_awatop_o);
    if (last_aw_.valid && payload.w != last_aw_.payload.w)
      ERROR("axi: AW payload changed while AWVALID waited for AWREADY");
    last_aw_.valid = !aw_ready_;
    last_aw_.payload = payload;
    if (aw_ready_) {
      WriteBurst burst;
      burst.id = top->axi_awid_o;
      burst.addr = top->axi_awaddr_o;
      burst.len = top->axi_awlen_o;
      burst.size = top->axi_awsize_o;
      burst.burst = top->axi_awburst_o;
      burst.atop = top->axi_awatop_o;
      burst.cache = top->axi_awcache_o;
      burst.prot = top->axi_awprot_o;
      burst.accept_cycle = cycle;
      check_aw(burst);
      bool returns_data = (burst.atop >> 4) == 2 || burst.atop == 0x30 || burst.atop == 0x31;
      line_busy_[line_of(burst.addr)] += returns_data ? 2 : 1;
      aw_queue_.push_back(burst);
      aw_count++;
    }
  } else if (last_aw_.valid) {
    ERROR("axi: AWVALID dropped before AWREADY");
    last_aw_.valid = false;
  }

  // write data
  if (top->axi_wvalid_o) {
    WBeat beat;
    beat.data = from_port(top->axi_wdata_o);
    uint64_t strobes = top->axi_wstrb_o;
    beat.strb_low = static_cast<uint32_t>(strobes);
    beat.strb_high = static_cast<uint32_t>(strobes >> 32);
    beat.last = top->axi_wlast_o;
    Bits payload = beat.data;
    if (last_w_.valid && (payload.w != last_w_.payload.w || last_w_.a != strobes ||
                          last_w_.b != static_cast<uint64_t>(beat.last)))
      ERROR("axi: W payload changed while WVALID waited for WREADY");
    last_w_.valid = !w_ready_;
    last_w_.payload = payload;
    last_w_.a = strobes;
    last_w_.b = beat.last;
    if (w_ready_) {
      w_queue_.push_back(beat);
      w_beats++;
    }
  } else if (last_w_.valid) {
    ERROR("axi: WVALID dropped before WREADY");
    last_w_.valid = false;
  }
  complete_writes(cycle);

  // read data
  if (on_r_cycle) on_r_cycle(cycle, r_valid_, r_valid_ ? r_beat_.id : -1, r_valid_ && top->axi_rready_o);
  if (r_valid_ && !top->axi_rready_o) r_waited_ = true;
  if (r_valid_ && top->axi_rready_o) {
    beats_by_id[r_beat_.id].taken++;
    auto found = reads_.find(r_beat_.id);
    if (found != reads_.end()) {
      if (!found->second.atomic) {
        fill_backed_up_ = r_waited_;
        r_beats++;
        last_r_beat_cycle = cycle;
      }
      found->second.sent++;
      if (found->second.sent >= found->second.beats) {
        if (!found->second.atomic) r_last_log.push_back({cycle, line_of(found->second.addr)});
        line_release(line_of(found->second.addr));
        reads_.erase(found);
      }
    }
    r_valid_ = false;
  }

  // write response
  if (b_valid_ && top->axi_bready_o) {
    line_release(b_current_.line);
    b_valid_ = false;
    if (!b_current_.writeback) {
      writethrough_b_log.push_back({cycle, b_current_.line});
      if (on_writethrough_b) on_writethrough_b(b_current_.line, cycle);
    }
  }
}
