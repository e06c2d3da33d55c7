// Port models of the top-level testbench: MAC, switch, DRAM and host memory
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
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

// DRAM: reorders responses across IDs, in order within an ID, fixed latency, shared data
// bandwidth of a fraction of a beat per cycle, sparse storage that reads random data where
// nothing was written
class Dram {
 public:
  uint64_t latency = 160;          // 400 ns
  double beats_per_cycle = 0.70;   // 17.9 of 25.6 GB/s
  uint64_t seed = 1;
  double error_probability = 0.0;
  Failures* failures = nullptr;
  uint64_t reads = 0, writes = 0, read_beats = 0, write_beats = 0;
  int max_outstanding = 256;
  uint64_t starved_cycles = 0;  // a read burst ready, no bandwidth token

  struct Burst {
    uint32_t id = 0;
    uint64_t address = 0;
    int beats = 0;
    uint64_t ready_cycle = 0;
    int sent = 0;
    bool error = false;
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
        top->m_axi_dram_bresp = bresp_[i].error ? 2 : 0;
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
      top->m_axi_dram_rresp = b.error ? 2 : 0;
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
      check_burst("AR", b.address, b.beats, top->m_axi_dram_arsize, top->m_axi_dram_arburst);
      for (int i = 0; i < b.beats; i++) b.data.push_back(read_line((b.address >> 6) + uint64_t(i)));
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
      writes++;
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
  double tokens_ = 0;
  int r_index_ = -1;
  int b_index_ = -1;
};

// host memory: writes only
class Host {
 public:
  uint64_t latency = 60;
  Failures* failures = nullptr;
  std::unordered_map<uint64_t, uint8_t> memory;

  uint8_t byte(uint64_t address) const {
    auto it = memory.find(address);
    return it == memory.end() ? 0 : it->second;
  }

  void drive(Vmw_top* top, uint64_t cycle) {
    top->m_axi_host_awready = !pending_;
    top->m_axi_host_wready = pending_;
    top->m_axi_host_arready = 1;
    top->m_axi_host_rvalid = 0;
    top->m_axi_host_bvalid = 0;
    if (!bresp_.empty() && bresp_.front().second <= cycle) {
      top->m_axi_host_bvalid = 1;
      top->m_axi_host_bid = bresp_.front().first;
      top->m_axi_host_bresp = 0;
    }
  }

  void sample(Vmw_top* top, uint64_t cycle) {
    if (top->m_axi_host_arvalid) failures->add("host master issued a read");
    if (top->m_axi_host_awvalid && top->m_axi_host_awready) {
      pending_ = true;
      id_ = top->m_axi_host_awid;
      address_ = top->m_axi_host_awaddr;
      beats_ = int(top->m_axi_host_awlen) + 1;
      sent_ = 0;
      if (top->m_axi_host_awsize != 5) failures->add("host AWSIZE not 5");
      if (top->m_axi_host_awburst != 1) failures->add("host AWBURST not INCR");
    }
    if (top->m_axi_host_wvalid && top->m_axi_host_wready) {
      uint32_t strobes = top->m_axi_host_wstrb;
      uint64_t base = (address_ & ~uint64_t(31)) + uint64_t(sent_) * 32;
      for (int i = 0; i < 32; i++)
        if ((strobes >> i) & 1) memory[base + uint64_t(i)] = wide_byte(top->m_axi_host_wdata, i);
      sent_++;
      bool last = sent_ == beats_;
      if (bool(top->m_axi_host_wlast) != last) failures->add("host WLAST does not match AWLEN");
      if (last) {
        bresp_.push_back({id_, cycle + latency});
        pending_ = false;
      }
    }
    if (top->m_axi_host_bvalid && top->m_axi_host_bready) bresp_.pop_front();
  }

  void reset() {
    pending_ = false;
    bresp_.clear();
  }

 private:
  bool pending_ = false;
  uint32_t id_ = 0;
  uint64_t address_ = 0;
  int beats_ = 0;
  int sent_ = 0;
  std::deque<std::pair<uint32_t, uint64_t>> bresp_;
};

}  // namespace tb
