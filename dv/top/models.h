// Port models of the top-level testbench: MAC, switch, DRAM and host memory
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vmw_top.h"

namespace tb {

// wide signals as 32-bit words
template <typename Wide>
inline uint8_t wide_byte(const Wide& w, int i) {
  return uint8_t(w[i / 4] >> (8 * (i % 4)));
}
template <typename Wide>
inline void set_wide_byte(Wide& w, int i, uint8_t value) {
  uint32_t& word = w[i / 4];
  word = (word & ~(0xFFu << (8 * (i % 4)))) | (uint32_t(value) << (8 * (i % 4)));
}

struct Failures {
  std::vector<std::string> lines;
  void add(const std::string& text) {
    if (lines.size() < 200) lines.push_back(text);
  }
  bool any() const { return !lines.empty(); }

  // one line per finding, which scripts/run_tests.sh matches against dv/known_failures.txt
  void print() const {
    for (const std::string& line : lines) printf("FAIL check: %s\n", line.c_str());
  }
};

// MAC stream: frames paced at line rate, back to back, or with random idle cycles
struct IngressFrame {
  std::vector<uint8_t> bytes;
  bool mac_error = false;
  uint64_t id = 0;
};

class Mac {
 public:
  enum class Mode { kLineRate, kBurst, kRandomIdle };
  Mode mode = Mode::kLineRate;
  double idle_probability = 0.0;  // random idle between beats
  double line_bytes_per_cycle = 31.25;
  std::deque<IngressFrame> queue;
  uint64_t frames_sent = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t stall_cycles = 0;  // beat offered, tready low
  std::vector<uint64_t> end_cycle;  // per frame id, cycle of its last beat

  void push(const IngressFrame& frame) { queue.push_back(frame); }
  bool idle() const { return queue.empty() && !active_; }

  void drive(Vmw_top* top, uint64_t cycle, std::mt19937_64& rng) {
    valid_ = false;
    if (!active_ && !queue.empty()) {
      if (mode == Mode::kLineRate && double(cycle) < next_start_) {
      } else {
        active_ = true;
        offset_ = 0;
        if (mode == Mode::kLineRate) {
          // restart the pacing only after an idle gap, so rounding to whole cycles does not drift
          if (next_start_ + 1.0 < double(cycle)) next_start_ = double(cycle);
          next_start_ += double(queue.front().bytes.size() + 24) / line_bytes_per_cycle;
        }
      }
    }
    if (active_ && mode == Mode::kRandomIdle && !holding_ && (rng() % 1000) < idle_probability * 1000) {
      top->s_axis_tvalid = 0;
      return;
    }
    if (active_) {
      const IngressFrame& f = queue.front();
      size_t remaining = f.bytes.size() - offset_;
      size_t count = remaining < 64 ? remaining : 64;
      for (int i = 0; i < 16; i++) top->s_axis_tdata[i] = 0;
      for (size_t i = 0; i < count; i++) set_wide_byte(top->s_axis_tdata, int(i), f.bytes[offset_ + i]);
      top->s_axis_tkeep = count == 64 ? ~uint64_t(0) : ((uint64_t(1) << count) - 1);
      top->s_axis_tlast = remaining <= 64;
      top->s_axis_tuser = remaining <= 64 && f.mac_error;
      valid_ = true;
    }
    top->s_axis_tvalid = valid_;
  }

  // after eval, before the clock edge
  void sample(Vmw_top* top, uint64_t cycle) {
    if (!valid_) return;
    if (!top->s_axis_tready) {
      stall_cycles++;
      holding_ = true;
      return;
    }
    holding_ = false;
    if (frames_sent == 0 && offset_ == 0) first_beat_cycle = cycle;
    offset_ += 64;
    if (offset_ >= queue.front().bytes.size()) {
      uint64_t id = queue.front().id;
      if (end_cycle.size() <= id) end_cycle.resize(id + 1, 0);
      end_cycle[id] = cycle;
      last_beat_cycle = cycle;
      queue.pop_front();
      active_ = false;
      frames_sent++;
    }
  }

  void reset() {
    queue.clear();
    active_ = false;
    holding_ = false;
    valid_ = false;
  }

 private:
  bool active_ = false;
  bool holding_ = false;
  bool valid_ = false;
  size_t offset_ = 0;
  double next_start_ = 0;
};

// switch side: random backpressure, frames collected whole
struct EgressFrame {
  std::vector<uint8_t> bytes;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

class Switch {
 public:
  double ready_probability = 1.0;
  std::vector<EgressFrame> frames;
  Failures* failures = nullptr;

  void drive(Vmw_top* top, std::mt19937_64& rng) {
    ready_ = ready_probability >= 1.0 || double(rng() % 10000) < ready_probability * 10000;
    top->m_axis_tready = ready_;
  }
  void sample(Vmw_top* top, uint64_t cycle) {
    if (!(top->m_axis_tvalid && ready_)) return;
    if (current_.bytes.empty()) current_.first_cycle = cycle;
    uint64_t keep = top->m_axis_tkeep;
    int count = 0;
    while (count < 64 && ((keep >> count) & 1)) count++;
    if (count < 64 && (keep >> count) != 0) failures->add("m_axis tkeep not contiguous");
    if (!top->m_axis_tlast && count != 64) failures->add("m_axis tkeep not full before tlast");
    if (top->m_axis_tuser) failures->add("m_axis tuser set");
    for (int i = 0; i < count; i++) current_.bytes.push_back(wide_byte(top->m_axis_tdata, i));
    if (top->m_axis_tlast) {
      current_.last_cycle = cycle;
      frames.push_back(current_);
      current_ = EgressFrame();
    }
  }
  // a frame cut by reset ends without tlast
  void reset() { current_ = EgressFrame(); }
  bool in_frame() const { return !current_.bytes.empty(); }

 private:
  bool ready_ = true;
  EgressFrame current_;
};

// an address range answered with an error response while it is on
struct ErrorWindow {
  bool on = false;
  uint64_t from = 0;  // byte addresses, to excluded
  uint64_t to = 0;
  int response = 2;   // 2 SLVERR, 3 DECERR
  uint64_t taken = 0; // read beats or write bursts answered with it
  uint64_t bursts = 0; // read bursts with at least one beat answered with it
  bool covers(uint64_t address) const { return on && address >= from && address < to; }
  bool overlaps(uint64_t address, int beats) const {
    return on && address < to && address + uint64_t(beats) * 64 > from;
  }
};

// DRAM: reorders responses across IDs, in order within an ID, fixed latency, shared data
// bandwidth of a fraction of a beat per cycle, sparse storage that reads random data where
// nothing was written
class Dram {
 public:
  uint64_t latency = 160;          // 400 ns
  double beats_per_cycle = 0.70;   // 17.9 of 25.6 GB/s
  uint64_t seed = 1;
  double error_probability = 0.0;
  // error responses by line address (2 SLVERR, 3 DECERR), each taken by the next read burst
  // that covers the line
  std::map<uint64_t, int> read_errors;
  uint64_t read_errors_taken = 0;
  Failures* failures = nullptr;
  uint64_t reads = 0, writes = 0, read_beats = 0, write_beats = 0;
  int max_outstanding = 256;
  uint64_t starved_cycles = 0;  // a read burst ready, no bandwidth token
  // Every read beat inside read_window carries its error response and random data, as a
  // controller returns what it read after an uncorrectable error. A write burst that touches
  // write_window gets its error on B.
  ErrorWindow read_window;
  ErrorWindow write_window;
  std::function<void(uint64_t address, int beats)> on_write;  // each AW taken

  struct Burst {
    uint32_t id = 0;
    uint64_t address = 0;
    int beats = 0;
    uint64_t ready_cycle = 0;
    int sent = 0;
    bool error = false;
    int response = 0;
    std::vector<int> beat_response;
    std::vector<std::array<uint8_t, 64>> data;
  };

  std::array<uint8_t, 64> read_line(uint64_t line) const {
    auto it = memory_.find(line);
    if (it != memory_.end()) return it->second;
    std::array<uint8_t, 64> bytes;
    std::mt19937_64 fill(line * 0x9E3779B97F4A7C15ull ^ seed);
    for (int i = 0; i < 64; i += 8) {
      uint64_t v = fill();
      for (int j = 0; j < 8; j++) bytes[size_t(i + j)] = uint8_t(v >> (8 * j));
    }
    return bytes;
  }
  bool written(uint64_t line) const { return memory_.count(line) != 0; }
  // a line placed straight into storage, as if written before the test
  void poke(uint64_t line, const std::array<uint8_t, 64>& bytes) { memory_[line] = bytes; }
  // read IDs with a burst outstanding
  size_t read_ids() const {
    std::set<uint32_t> ids;
    for (const Burst& b : reads_) ids.insert(b.id);
    return ids.size();
  }

  void drive(Vmw_top* top, uint64_t cycle, std::mt19937_64& rng) {
    tokens_ += beats_per_cycle;
    if (tokens_ > 4) tokens_ = 4;
    int outstanding = int(reads_.size() + bresp_.size());
    top->m_axi_dram_arready = outstanding < max_outstanding;
    top->m_axi_dram_awready = outstanding < max_outstanding && !aw_.has_value_;
    top->m_axi_dram_wready = aw_.has_value_ && tokens_ >= 1.0;
    top->m_axi_dram_bvalid = 0;
    b_index_ = -1;
    for (size_t i = 0; i < bresp_.size(); i++)
      if (bresp_[i].ready_cycle <= cycle) {
        b_index_ = int(i);
        top->m_axi_dram_bvalid = 1;
        top->m_axi_dram_bid = bresp_[i].id;
        top->m_axi_dram_bresp = bresp_[i].response ? bresp_[i].response : bresp_[i].error ? 2 : 0;
        break;
      }

    // pick a ready burst, at most one per ID in order, at random across IDs
    if (r_index_ < 0 && tokens_ >= 1.0) {
      std::vector<int> candidates;
      std::map<uint32_t, bool> seen;
      for (size_t i = 0; i < reads_.size(); i++) {
        if (seen[reads_[i].id]) continue;
        seen[reads_[i].id] = true;
        if (reads_[i].ready_cycle <= cycle) candidates.push_back(int(i));
      }
      if (!candidates.empty()) r_index_ = candidates[rng() % candidates.size()];
    } else if (tokens_ < 1.0) {
      bool waiting = r_index_ >= 0;
      for (size_t i = 0; i < reads_.size() && !waiting; i++) waiting = reads_[i].ready_cycle <= cycle;
      if (waiting) starved_cycles++;
    }
    top->m_axi_dram_rvalid = 0;
    if (r_index_ >= 0 && tokens_ >= 1.0) {
      Burst& b = reads_[size_t(r_index_)];
      top->m_axi_dram_rvalid = 1;
      top->m_axi_dram_rid = b.id;
      int beat = b.beat_response.empty() ? 0 : b.beat_response[size_t(b.sent)];
      top->m_axi_dram_rresp = beat ? beat : b.response ? b.response : b.error ? 2 : 0;
      top->m_axi_dram_rlast = b.sent + 1 == b.beats;
      for (int i = 0; i < 64; i++) set_wide_byte(top->m_axi_dram_rdata, i, b.data[size_t(b.sent)][size_t(i)]);
    }
  }

  void sample(Vmw_top* top, uint64_t cycle, std::mt19937_64& rng) {
    if (top->m_axi_dram_arvalid && top->m_axi_dram_arready) {
      Burst b;
      b.id = top->m_axi_dram_arid;
      b.address = top->m_axi_dram_araddr;
      b.beats = int(top->m_axi_dram_arlen) + 1;
      b.ready_cycle = cycle + latency;
      b.error = error_probability > 0 && double(rng() % 10000) < error_probability * 10000;
      for (int i = 0; i < b.beats; i++) {
        auto chosen = read_errors.find((b.address >> 6) + uint64_t(i));
        if (chosen == read_errors.end()) continue;
        b.response = chosen->second;
        read_errors.erase(chosen);
        read_errors_taken++;
      }
      check_burst("AR", b.address, b.beats, top->m_axi_dram_arsize, top->m_axi_dram_arburst);
      for (int i = 0; i < b.beats; i++) b.data.push_back(read_line((b.address >> 6) + uint64_t(i)));
      if (read_window.overlaps(b.address, b.beats)) {
        b.beat_response.assign(size_t(b.beats), 0);
        read_window.bursts++;
        for (int i = 0; i < b.beats; i++) {
          if (!read_window.covers(b.address + uint64_t(i) * 64)) continue;
          b.beat_response[size_t(i)] = read_window.response;
          for (int j = 0; j < 64; j += 8) {
            uint64_t v = garble_();
            for (int k = 0; k < 8; k++) b.data[size_t(i)][size_t(j + k)] = uint8_t(v >> (8 * k));
          }
          read_window.taken++;
        }
      }
      reads_.push_back(b);
      reads++;
    }
    if (top->m_axi_dram_awvalid && top->m_axi_dram_awready) {
      aw_.has_value_ = true;
      aw_.burst = Burst();
      aw_.burst.id = top->m_axi_dram_awid;
      aw_.burst.address = top->m_axi_dram_awaddr;
      aw_.burst.beats = int(top->m_axi_dram_awlen) + 1;
      check_burst("AW", aw_.burst.address, aw_.burst.beats, top->m_axi_dram_awsize, top->m_axi_dram_awburst);
      if (write_window.overlaps(aw_.burst.address, aw_.burst.beats)) {
        aw_.burst.response = write_window.response;
        write_window.taken++;
      }
      writes++;
      if (on_write) on_write(aw_.burst.address, aw_.burst.beats);
    }
    if (top->m_axi_dram_wvalid && top->m_axi_dram_wready) {
      tokens_ -= 1.0;
      write_beats++;
      if (top->m_axi_dram_wstrb != ~uint64_t(0)) failures->add("DRAM write with partial strobes");
      std::array<uint8_t, 64> line;
      for (int i = 0; i < 64; i++) line[size_t(i)] = wide_byte(top->m_axi_dram_wdata, i);
      memory_[(aw_.burst.address >> 6) + uint64_t(aw_.burst.sent)] = line;
      aw_.burst.sent++;
      bool last = aw_.burst.sent == aw_.burst.beats;
      if (bool(top->m_axi_dram_wlast) != last) failures->add("DRAM WLAST does not match AWLEN");
      if (last) {
        aw_.burst.ready_cycle = cycle + latency / 4;
        aw_.burst.error = error_probability > 0 && double(rng() % 10000) < error_probability * 10000;
        bresp_.push_back(aw_.burst);
        aw_.has_value_ = false;
      }
    }
    if (b_index_ >= 0 && top->m_axi_dram_bready) bresp_.erase(bresp_.begin() + b_index_);
    if (top->m_axi_dram_rvalid && top->m_axi_dram_rready) {
      tokens_ -= 1.0;
      read_beats++;
      Burst& b = reads_[size_t(r_index_)];
      b.sent++;
      if (b.sent == b.beats) {
        reads_.erase(reads_.begin() + r_index_);
        r_index_ = -1;
      }
    }
  }

  // in-flight transfers are lost with a reset, the storage stays
  void reset() {
    reads_.clear();
    bresp_.clear();
    aw_.has_value_ = false;
    r_index_ = -1;
  }

 private:
  void check_burst(const char* channel, uint64_t address, int beats, int size, int burst) {
    if (size != 6) failures->add(std::string("DRAM ") + channel + " AxSIZE not 6");
    if (burst != 1) failures->add(std::string("DRAM ") + channel + " AxBURST not INCR");
    if (address % 64) failures->add(std::string("DRAM ") + channel + " address not 64-byte aligned");
    if ((address >> 12) != ((address + uint64_t(beats) * 64 - 1) >> 12))
      failures->add(std::string("DRAM ") + channel + " burst crosses 4 KiB");
  }

  struct PendingWrite {
    bool has_value_ = false;
    Burst burst;
  } aw_;
  std::deque<Burst> reads_;
  std::deque<Burst> bresp_;
  std::unordered_map<uint64_t, std::array<uint8_t, 64>> memory_;
  std::mt19937_64 garble_{0x5EEDull};
  double tokens_ = 0;
  int r_index_ = -1;
  int b_index_ = -1;
};

// host memory: alert and mirror writes, descriptor reads of up to eight beats, and the mirror ring protocol
// checked on every write
struct MirrorCopy {
  uint64_t index = 0;  // descriptors taken since reset
  uint64_t slot_address = 0;
  bool read_done = false;
  bool desc_error = false;
  uint64_t buffer = 0;
  uint32_t size = 0;
  uint64_t bursts = 0;
  uint64_t bytes = 0;
  bool last_partial = false;
  bool last_short = false;  // a burst of fewer than eight beats was seen
};

// one completion as the model saw it written, for the software side
struct MirrorCompletion {
  uint64_t index = 0;
  uint64_t cycle = 0;
  bool desc_error = false;
  uint64_t data_bytes = 0;
};

// Interrupt moderation of the mirror ring, as the irq pin shows it while IRQ_ENABLE holds only
// the mirror bit. The cycle in which a clear takes effect is not specified, so the pin is not
// checked from the clear's write until two cycles after its response, and a completion response
// in that window makes the count unknown until the next clear.
struct IrqModel {
  uint32_t count = 0;
  uint32_t timer = 0;
  uint64_t responses = 0;
  uint64_t first = 0;
  uint64_t set_at = UINT64_MAX;
  uint64_t clear_at = 0;
  uint64_t settled_at = UINT64_MAX;
  bool clearing = false;
  bool unknown = true;
  uint64_t raised = 0;
  uint64_t checked = 0;
  bool level = false;

  void response(uint64_t cycle) {
    if (clearing || cycle <= settled_at) unknown = true;
    if (responses++ == 0) first = cycle;
    uint32_t need = count ? count : 1;
    if (responses >= need && set_at == UINT64_MAX) set_at = cycle + 2;
  }
  bool expected(uint64_t cycle) {
    if (timer && responses && set_at == UINT64_MAX && cycle >= first + 256ull * timer + 2)
      set_at = first + 256ull * timer + 2;
    return cycle >= set_at;
  }
  void cleared(uint64_t cycle, bool only_mirror_enabled) {
    responses = 0;
    set_at = UINT64_MAX;
    clear_at = cycle;
    clearing = true;
    unknown = !only_mirror_enabled;
  }
  void clear_response(uint64_t cycle) {
    clearing = false;
    settled_at = cycle + 2;
  }
  bool checking(uint64_t cycle) const { return !unknown && !clearing && cycle > settled_at; }
};

class Host {
 public:
  uint64_t latency = 60;       // write response
  uint64_t read_latency = 40;  // descriptor read data
  double aw_ready = 1.0;       // per-cycle probabilities of ready
  double w_ready = 1.0;
  double ar_ready = 1.0;
  double write_error = 0.0;  // BRESP SLVERR
  std::set<uint64_t> read_error_at;  // descriptor indices answered with SLVERR
  Failures* failures = nullptr;
  std::unordered_map<uint64_t, uint8_t> memory;
  std::mt19937_64 rng{0x486F7374};

  // ring registers as taken on the AXI4-Lite port
  uint64_t alert_base = 0;
  int alert_size_log2 = 0;
  bool mirror_on = false;
  uint64_t mirror_base = 0;
  int mirror_size_log2 = 0;
  uint64_t posted = 0;  // MIRROR_POST as a running count
  uint32_t irq_enable = 0;

  // what the model saw
  uint64_t reads = 0, read_errors = 0, write_errors = 0, data_bursts = 0;  // reads counts descriptors
  uint64_t read_bursts = 0, long_reads = 0;
  uint64_t completions_written = 0, completions_acked = 0;
  std::deque<MirrorCopy> copies;  // descriptors taken, completion not yet written
  std::vector<MirrorCompletion> completions;
  std::vector<uint64_t> ack_cycles;  // B responses of completions
  IrqModel mirror_irq;
  uint64_t last_cycle = 0;

  uint8_t byte(uint64_t address) const {
    auto it = memory.find(address);
    return it == memory.end() ? 0 : it->second;
  }
  uint64_t word(uint64_t address, int bytes) const {
    uint64_t value = 0;
    for (int i = 0; i < bytes; i++) value |= uint64_t(byte(address + uint64_t(i))) << (8 * i);
    return value;
  }
  uint64_t mirror_slot(uint64_t index) const {
    return (mirror_base & ~uint64_t(31)) + 32 * (index % (uint64_t(1) << mirror_size_log2));
  }
  bool reading() const { return reading_; }
  // descriptors read ahead wait in copies until a copy uses them, so a copy is in flight from
  // its first burst, or while a read is outstanding, until the completion's response
  bool mirror_idle() const {
    return (copies.empty() || copies.front().bursts == 0) && completions_acked == completions_written && !reading_;
  }

  void drive(Vmw_top* top, uint64_t cycle) {
    aw_ready_ = !pending_ && chance(aw_ready);
    w_ready_ = pending_ && chance(w_ready);
    top->m_axi_host_awready = aw_ready_;
    top->m_axi_host_wready = w_ready_;
    top->m_axi_host_arready = chance(ar_ready);
    top->m_axi_host_rvalid = 0;
    top->m_axi_host_rlast = 1;
    if (!rdata_.empty() && rdata_.front().ready <= cycle) {
      const Read& r = rdata_.front();
      top->m_axi_host_rvalid = 1;
      top->m_axi_host_rlast = r.last;
      top->m_axi_host_rid = r.id;
      top->m_axi_host_rresp = r.error ? 2 : 0;
      for (int i = 0; i < 32; i++) set_wide_byte(top->m_axi_host_rdata, i, byte(r.address + uint64_t(i)));
    }
    top->m_axi_host_bvalid = 0;
    if (!bresp_.empty() && bresp_.front().ready <= cycle) {
      top->m_axi_host_bvalid = 1;
      top->m_axi_host_bid = bresp_.front().id;
      top->m_axi_host_bresp = bresp_.front().error ? 2 : 0;
    }
  }

  void sample(Vmw_top* top, uint64_t cycle) {
    last_cycle = cycle;
    snoop(top, cycle);
    if (top->m_axi_host_arvalid && top->m_axi_host_arready) take_read(top, cycle);
    if (top->m_axi_host_rvalid && top->m_axi_host_rready) {
      rdata_.pop_front();
      reading_ = !rdata_.empty();
    }
    if (top->m_axi_host_awvalid && top->m_axi_host_awready) {
      pending_ = true;
      id_ = top->m_axi_host_awid;
      address_ = top->m_axi_host_awaddr;
      beats_ = int(top->m_axi_host_awlen) + 1;
      sent_ = 0;
      burst_strobes_.clear();
      if (top->m_axi_host_awsize != 5) failures->add("host AWSIZE not 5");
      if (top->m_axi_host_awburst != 1) failures->add("host AWBURST not INCR");
      if (address_ % 32) failures->add("host AW address not 32-byte aligned");
      if ((address_ >> 12) != ((address_ + uint64_t(beats_) * 32 - 1) >> 12)) failures->add("host burst crosses 4 KiB");
    }
    if (top->m_axi_host_wvalid && top->m_axi_host_wready) {
      uint32_t strobes = top->m_axi_host_wstrb;
      uint64_t base = (address_ & ~uint64_t(31)) + uint64_t(sent_) * 32;
      for (int i = 0; i < 32; i++)
        if ((strobes >> i) & 1) memory[base + uint64_t(i)] = wide_byte(top->m_axi_host_wdata, i);
      burst_strobes_.push_back(strobes);
      sent_++;
      bool last = sent_ == beats_;
      if (bool(top->m_axi_host_wlast) != last) failures->add("host WLAST does not match AWLEN");
      if (last) {
        Write w;
        w.id = id_;
        w.ready = cycle + latency;
        w.error = chance_error(write_error);
        w.kind = classify(cycle);
        bresp_.push_back(w);
        pending_ = false;
      }
    }
    if (top->m_axi_host_bvalid && top->m_axi_host_bready) {
      const Write& w = bresp_.front();
      if (w.error) write_errors++;
      if (w.kind == Kind::kCompletion) {
        completions_acked++;
        ack_cycles.push_back(cycle);
        mirror_irq.response(cycle);
      }
      bresp_.pop_front();
    }

    // the pin settles in the cycle after a clear
    if (irq_enable == 2 && mirror_irq.checking(cycle)) {
      bool level = top->irq;
      bool expected = mirror_irq.expected(cycle);
      if (level && !mirror_irq.level) mirror_irq.raised++;
      mirror_irq.checked++;
      if (level != expected && mismatches_++ < 5)
        failures->add("mirror interrupt " + std::string(level ? "high" : "low") + " at cycle " +
                      std::to_string(cycle) + ", the moderation rule gives " + (expected ? "high" : "low") + " (" +
                      std::to_string(mirror_irq.responses) + " completions since the clear)");
      mirror_irq.level = level;
    }
  }

  // in-flight transfers are lost with a reset, and the rings start again from zero
  void reset() {
    pending_ = false;
    reading_ = false;
    bresp_.clear();
    rdata_.clear();
    copies.clear();
    completions.clear();
    ack_cycles.clear();
    lite_address_valid_ = false;
    lite_data_valid_ = false;
    alert_base = 0;
    alert_size_log2 = 0;
    mirror_on = false;
    mirror_base = 0;
    mirror_size_log2 = 0;
    irq_enable = 0;
    mirror_irq = IrqModel();
    posted = 0;
    taken_ = 0;
    completions_written = 0;
    completions_acked = 0;
    reads = read_errors = write_errors = data_bursts = 0;
    read_bursts = long_reads = 0;
    read_error_at.clear();
  }

 private:
  enum class Kind { kAlert, kData, kCompletion, kStray };
  struct Write {
    uint32_t id = 0;
    uint64_t ready = 0;
    bool error = false;
    Kind kind = Kind::kStray;
  };
  struct Read {
    uint32_t id = 0;
    uint64_t address = 0;
    uint64_t ready = 0;
    bool error = false;
    bool last = true;
  };

  // register writes as the AXI4-Lite port takes them
  void snoop(Vmw_top* top, uint64_t cycle) {
    if (top->s_axil_bvalid && top->s_axil_bready && mirror_irq.clearing) mirror_irq.clear_response(cycle);
    if (top->s_axil_awvalid && top->s_axil_awready) {
      lite_address_ = top->s_axil_awaddr;
      lite_address_valid_ = true;
    }
    if (top->s_axil_wvalid && top->s_axil_wready) {
      lite_data_ = top->s_axil_wdata;
      lite_strobes_ = top->s_axil_wstrb;
      lite_data_valid_ = true;
    }
    if (!lite_address_valid_ || !lite_data_valid_) return;
    lite_address_valid_ = lite_data_valid_ = false;
    uint32_t& value = registers_[lite_address_ & 0xFFFC];
    for (int i = 0; i < 4; i++)
      if ((lite_strobes_ >> i) & 1) value = (value & ~(0xFFu << (8 * i))) | (lite_data_ & (0xFFu << (8 * i)));
    auto reg = [&](uint32_t offset) { return uint64_t(registers_[offset]); };
    switch (lite_address_ & 0xFFFC) {
      case 0x0080:
      case 0x0084: alert_base = reg(0x0080) | reg(0x0084) << 32; break;
      case 0x0088: alert_size_log2 = std::min<int>(int(reg(0x0088) & 31), 15); break;
      case 0x0094: mirror_irq.count = uint32_t(reg(0x0094) & 0xFFFF); break;
      case 0x0098: mirror_irq.timer = uint32_t(reg(0x0098) & 0xFFFF); break;
      case 0x009C:
        if ((lite_data_ & 2) && (lite_strobes_ & 1)) mirror_irq.cleared(cycle, irq_enable == 2);
        break;
      case 0x00A0: irq_enable = uint32_t(reg(0x00A0) & 7); break;
      case 0x00C0:
      case 0x00C4:
        mirror_base = reg(0x00C0) | reg(0x00C4) << 32;
        mirror_on = true;
        break;
      case 0x00C8: mirror_size_log2 = std::min<int>(int(reg(0x00C8) & 31), 15); break;
      case 0x00D0: posted += ((reg(0x00D0) & 0xFFFF) - (posted & 0xFFFF)) & 0xFFFF; break;
      default: break;
    }
  }

  bool chance(double p) { return p >= 1.0 || double(rng() % 10000) < p * 10000; }
  bool chance_error(double p) { return p > 0 && double(rng() % 10000) < p * 10000; }
  void fail(const std::string& text) { failures->add("mirror ring: " + text); }

  // a descriptor read covers the next posted slots, one 32-byte beat each, at most eight and not
  // past the ring end or a 4 KiB boundary
  void take_read(Vmw_top* top, uint64_t cycle) {
    uint64_t address = top->m_axi_host_araddr;
    uint64_t beats = uint64_t(top->m_axi_host_arlen) + 1;
    if (beats > 8) fail("descriptor read of more than eight beats");
    if (top->m_axi_host_arsize != 5) fail("descriptor read ARSIZE not 5");
    if (top->m_axi_host_arburst != 1) fail("descriptor read ARBURST not INCR");
    if ((address & 0xFFF) + 32 * beats > 0x1000) fail("descriptor read crosses 4 KiB");
    if (mirror_on && taken_ % (uint64_t(1) << mirror_size_log2) + beats > (uint64_t(1) << mirror_size_log2))
      fail("descriptor read past the end of the ring");
    read_bursts++;
    if (beats > 1) long_reads++;
    uint64_t ready = cycle + read_latency;
    if (!rdata_.empty()) ready = std::max(ready, rdata_.back().ready + 1);
    for (uint64_t k = 0; k < beats; k++) {
      MirrorCopy copy;
      copy.index = taken_;
      copy.slot_address = mirror_slot(taken_);
      uint64_t beat_address = address + 32 * k;
      if (!mirror_on) fail("descriptor read while no mirror ring is set");
      else if (taken_ >= posted) fail("descriptor " + std::to_string(taken_) + " read before it was posted");
      else if (beat_address != copy.slot_address)
        fail("descriptor read at 0x" + hex64(beat_address) + ", the next posted slot is at 0x" +
             hex64(copy.slot_address));
      Read r;
      r.id = top->m_axi_host_arid;
      r.address = beat_address & ~uint64_t(31);
      r.ready = ready + k;
      r.error = read_error_at.count(taken_) != 0;
      r.last = k + 1 == beats;
      copy.desc_error = r.error;
      copy.buffer = word(copy.slot_address, 8) & ~uint64_t(0xFF);
      copy.size = uint32_t(word(copy.slot_address + 8, 2));
      reads++;
      if (r.error) read_errors++;
      rdata_.push_back(r);
      copies.push_back(copy);
      taken_++;
    }
    reading_ = true;
  }

  // every write is an alert record, a burst of the oldest copy or that copy's completion
  Kind classify(uint64_t cycle) {
    uint64_t bytes = uint64_t(beats_) * 32;
    uint64_t alert_from = alert_base & ~uint64_t(63);
    if (address_ >= alert_from && address_ + bytes <= alert_from + 64 * (uint64_t(1) << alert_size_log2)) {
      bool full = burst_strobes_.size() == 2 && burst_strobes_[0] == 0xFFFFFFFFu && burst_strobes_[1] == 0xFFFFFFFFu;
      if (address_ % 64 || !full) failures->add("alert record write at 0x" + hex64(address_) + " not two full beats");
      return Kind::kAlert;
    }
    uint64_t ring_from = mirror_base & ~uint64_t(31);
    bool in_ring = mirror_on && address_ < ring_from + 32 * (uint64_t(1) << mirror_size_log2) &&
                   address_ + bytes > ring_from;
    if (copies.empty()) {
      fail(std::string(in_ring ? "completion" : "write") + " at 0x" + hex64(address_) +
           " with no descriptor taken and not completed");
      return Kind::kStray;
    }
    MirrorCopy& copy = copies.front();
    if (in_ring) {
      complete(copy, cycle);
      copies.pop_front();
      return Kind::kCompletion;
    }
    data(copy);
    return Kind::kData;
  }

  void data(MirrorCopy& copy) {
    std::string name = "copy " + std::to_string(copy.index);
    if (copy.desc_error) fail(name + " wrote data after a descriptor read error");
    if (copy.last_partial || copy.last_short) fail(name + " wrote a burst after its last beat");
    uint64_t expected = copy.buffer + 256 * copy.bursts;
    if (address_ != expected)
      fail(name + " burst " + std::to_string(copy.bursts) + " at 0x" + hex64(address_) + ", expected 0x" +
           hex64(expected));
    if (beats_ > 8) fail(name + " burst of more than eight beats");
    uint64_t bytes = 0;
    for (size_t i = 0; i < burst_strobes_.size(); i++) {
      uint32_t s = burst_strobes_[i];
      bool final = i + 1 == burst_strobes_.size();
      if (s == 0xFFFFFFFFu) {
        bytes += 32;
        continue;
      }
      // only the last beat of the copy may be partial, with bytes from byte 0
      if (!final || (s & (s + 1)) != 0 || s == 0) fail(name + " beat with strobes 0x" + hex64(s));
      copy.last_partial = true;
      while (s & 1) {
        bytes++;
        s >>= 1;
      }
    }
    if (beats_ < 8) copy.last_short = true;
    copy.bytes += bytes;
    copy.bursts++;
    data_bursts++;
    if (copy.bytes > copy.size)
      fail(name + " wrote " + std::to_string(copy.bytes) + " bytes into a buffer of " + std::to_string(copy.size));
  }

  // the completion goes over the slot the descriptor came from, as one beat with every strobe
  void complete(MirrorCopy& copy, uint64_t cycle) {
    std::string name = "completion " + std::to_string(copy.index);
    if (address_ != copy.slot_address)
      fail(name + " at 0x" + hex64(address_) + ", its descriptor was at 0x" + hex64(copy.slot_address));
    if (beats_ != 1 || burst_strobes_.empty() || burst_strobes_[0] != 0xFFFFFFFFu)
      fail(name + " not one beat with every strobe");
    uint64_t at = copy.slot_address;
    uint32_t length = uint32_t(word(at + 16, 2)), copied = uint32_t(word(at + 18, 2));
    uint8_t flags = byte(at + 20);
    if (!copy.desc_error) {
      if (word(at, 8) != copy.buffer) fail(name + " buffer address changed");
      if (word(at + 8, 2) != copy.size) fail(name + " buffer size changed");
    }
    for (int i = 10; i < 16; i++)
      if (byte(at + uint64_t(i)) != 0) fail(name + " byte " + std::to_string(i) + " not zero");
    for (int i = 21; i < 32; i++)
      if (byte(at + uint64_t(i)) != 0) fail(name + " byte " + std::to_string(i) + " not zero");
    uint32_t expected_copied = copy.desc_error ? 0 : std::min<uint32_t>(length, copy.size);
    uint8_t expected_flags = uint8_t(1 | (!copy.desc_error && length > copy.size ? 2 : 0) | (copy.desc_error ? 4 : 0));
    if (copied != expected_copied)
      fail(name + " says " + std::to_string(copied) + " bytes copied, expected " + std::to_string(expected_copied) +
           " (frame " + std::to_string(length) + ", buffer " + std::to_string(copy.size) + ")");
    if (copied != copy.bytes)
      fail(name + " says " + std::to_string(copied) + " bytes copied, " + std::to_string(copy.bytes) +
           " were written");
    if (flags != expected_flags) fail(name + " flags 0x" + hex64(flags) + ", expected 0x" + hex64(expected_flags));
    MirrorCompletion done;
    done.index = copy.index;
    done.cycle = cycle;
    done.desc_error = copy.desc_error;
    done.data_bytes = copy.bytes;
    completions.push_back(done);
    completions_written++;
  }

  static std::string hex64(uint64_t value) {
    char text[20];
    snprintf(text, sizeof text, "%lx", (unsigned long)value);
    return text;
  }

  bool pending_ = false;
  bool reading_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  uint32_t id_ = 0;
  uint64_t address_ = 0;
  int beats_ = 0;
  int sent_ = 0;
  uint64_t taken_ = 0;
  uint64_t mismatches_ = 0;
  bool lite_address_valid_ = false;
  bool lite_data_valid_ = false;
  uint32_t lite_address_ = 0;
  uint32_t lite_data_ = 0;
  uint32_t lite_strobes_ = 0;
  std::map<uint32_t, uint32_t> registers_;
  std::vector<uint32_t> burst_strobes_;
  std::deque<Write> bresp_;
  std::deque<Read> rdata_;
};

}  // namespace tb
