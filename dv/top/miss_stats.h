// Statistics of the miss-rate run, read from internal signals (never used for pass or fail)
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>

#include "Vmw_top.h"
#include "Vmw_top___024root.h"

namespace tb {

class MissStats {
 public:
  static constexpr int kPhases = 20;
  static constexpr int kParkEntries = 256;

  void sample(Vmw_top* top) {
    const Vmw_top___024root* r = top->rootp;
    cycles_++;

    // handlers by phase
    uint64_t active = r->mw_top__DOT__u_flw__DOT__u_miss__DOT__active;
    uint64_t slot_ready = r->mw_top__DOT__u_flw__DOT__u_miss__DOT__slot_ready;
    uint64_t dir_write = r->mw_top__DOT__u_flw__DOT__u_miss__DOT__dir_write_out;
    allocations_ += uint64_t(__builtin_popcountll(active & ~previous_active_));
    previous_active_ = active;
    uint64_t busy = uint64_t(__builtin_popcountll(active));
    busy_sum_ += busy;
    if (busy > busy_peak_) busy_peak_ = busy;
    if (busy == 64) all_busy_++;
    for (int h = 0; h < 64; h++) {
      if (!((active >> h) & 1)) continue;
      int phase = r->mw_top__DOT__u_flw__DOT__u_miss__DOT__phase[h];
      if (phase < kPhases) phase_cycles_[size_t(phase)]++;
      if (phase == kReady && !((slot_ready >> h) & 1)) ready_no_victim_++;
      if (phase == kDispatch && ((dir_write >> h) & 1)) dispatch_dir_write_++;
    }

    // park buffer and write-back table
    uint64_t waiting = r->mw_top__DOT__u_flw__DOT__u_park__DOT__count[64];
    wait_list_sum_ += waiting;
    if (waiting > wait_list_peak_) wait_list_peak_ = waiting;
    uint64_t credits_out = uint64_t(kParkEntries) - r->mw_top__DOT__u_prs__DOT__park_credits;
    park_sum_ += credits_out;
    if (credits_out > park_peak_) park_peak_ = credits_out;
    uint64_t pev = r->mw_top__DOT__u_flw__DOT__u_miss__DOT__u_write__DOT__pev_used;
    pev_sum_ += pev;
    if (pev > pev_peak_) pev_peak_ = pev;

    // mw_flw read credit at the DRAM port
    uint64_t credit = r->mw_top__DOT__u_mem__DOT__g_rdq__BRA__0__KET____DOT__u_rdq__DOT__credit;
    credit_sum_ += credit;
    if (credit < credit_low_) credit_low_ = credit;
    if (r->mw_top__DOT__u_mem__DOT__g_rdq__BRA__0__KET____DOT__u_rdq__DOT__mem_head_present &&
        !r->mw_top__DOT__u_mem__DOT__g_rdq__BRA__0__KET____DOT__u_rdq__DOT__head_valid)
      credit_blocked_++;

    // admission at the mw_prs mux, and the mw_flw input
    uint64_t fifo = r->mw_top__DOT__u_prs__DOT__fifo_count;
    fifo_sum_ += fifo;
    if (fifo > fifo_peak_) fifo_peak_ = fifo;
    bool offered = r->mw_top__DOT__u_prs__DOT__fifo_rd_valid && !r->mw_top__DOT__u_prs__DOT__mux_busy;
    if (offered && !r->mw_top__DOT__u_prs__DOT__mac_credit) refused_credit_++;
    else if (offered && !r->mw_top__DOT__u_prs__DOT__pbf_mac_room) refused_cells_++;
    else if (offered && !r->mw_top__DOT__u_prs__DOT__s1_ready) refused_downstream_++;
    if (r->mw_top__DOT__u_prs__DOT__fifo_rd_valid && r->mw_top__DOT__u_prs__DOT__mux_busy &&
        !r->mw_top__DOT__u_prs__DOT__s1_ready)
      frame_held_++;
    if (r->mw_top__DOT__u_flw__DOT__up_valid && !r->mw_top__DOT__u_flw__DOT__up_ready) flw_input_held_++;
    if (r->mw_top__DOT__u_flw__DOT__take_replay) flw_replay_++;

    // record stream behind mw_flw
    if (r->mw_top__DOT__flw_dn_valid && !r->mw_top__DOT__tro_up_ready) flw_out_held_++;
    if (r->mw_top__DOT__tro_dn_valid && !r->mw_top__DOT__anc_up_ready) tro_out_held_++;
    if (!r->mw_top__DOT__ver_up_ready) ver_not_ready_++;
    if (!r->mw_top__DOT__rul_up_ready) rul_not_ready_++;
    if (!r->mw_top__DOT__flw_ev_ready) ev_not_ready_++;
    if (r->mw_top__DOT__u_flw__DOT__fill_pick) fill_out_++;
    if (r->mw_top__DOT__u_flw__DOT__s3_valid && !r->mw_top__DOT__u_flw__DOT__s3_advance) s3_held_++;
    if (r->mw_top__DOT__u_flw__DOT__accept) flw_accept_++;

    // items of the mw_anc sequencer, one a cycle at most
    if (r->mw_top__DOT__u_anc__DOT__u_seq__DOT__s1_emit) {
      items_++;
      if (r->mw_top__DOT__u_anc__DOT__u_seq__DOT__s1_beat_valid) {
        beat_items_++;
      } else if (r->mw_top__DOT__u_anc__DOT__u_seq__DOT__s1_rec_valid) {
        int type = r->mw_top__DOT__u_anc__DOT__u_seq__DOT__s1_type;
        if (type < 8) record_items_[size_t(type)]++;
      }
    }
  }

  void print(double cycles_per_frame) const {
    double n = cycles_ ? double(cycles_) : 1.0;
    double misses = allocations_ ? double(allocations_) : 1.0;
    printf("miss statistics over %lu cycles, %lu handler allocations (%.2f cycles apart)\n",
           (unsigned long)cycles_, (unsigned long)allocations_, n / misses);
    printf("  handlers busy: mean %.1f, peak %lu, all 64 busy in %lu cycles\n", double(busy_sum_) / n,
           (unsigned long)busy_peak_, (unsigned long)all_busy_);
    static const char* names[kPhases] = {"idle",     "wait",      "dir_a",     "dir_b",    "dir_wait",
                                         "eval",     "ctx_req",   "ctx_wait",  "ctx_done", "set_req",
                                         "set_wait", "insert",    "ready",     "fill",     "dispatch",
                                         "fail",     "fail_disp", "stash",     "stash_w",  "drain"};
    double total = 0;
    for (int p = 0; p < kPhases; p++) {
      if (!phase_cycles_[size_t(p)]) continue;
      double mean = double(phase_cycles_[size_t(p)]) / n;
      double per_miss = double(phase_cycles_[size_t(p)]) / misses;
      total += per_miss;
      printf("  phase %-9s mean %5.1f handlers, %6.1f cycles a miss\n", names[p], mean, per_miss);
    }
    printf("  of ready, without victim %.1f cycles a miss; of dispatch, directory write out %.1f\n",
           double(ready_no_victim_) / misses, double(dispatch_dir_write_) / misses);
    printf("  handler lifetime %.1f cycles a miss; at %.2f cycles a frame, Little's law needs %.1f handlers\n",
           total, cycles_per_frame, total / cycles_per_frame);
    printf("  wait list: mean %.1f frames, peak %lu; park credits out: mean %.1f, peak %lu of %d\n",
           double(wait_list_sum_) / n, (unsigned long)wait_list_peak_, double(park_sum_) / n,
           (unsigned long)park_peak_, kParkEntries);
    printf("  write-back table: mean %.1f, peak %lu of 64\n", double(pev_sum_) / n, (unsigned long)pev_peak_);
    printf("  mw_flw DRAM read credit: mean %.1f beats, low %lu; head blocked by credit in %lu cycles\n",
           double(credit_sum_) / n, (unsigned long)credit_low_, (unsigned long)credit_blocked_);
    printf("  ingress FIFO: mean %.1f beats, peak %lu\n", double(fifo_sum_) / n, (unsigned long)fifo_peak_);
    printf("  MAC frame refused at the mux: park credit %lu, cells %lu, downstream %lu cycles; "
           "frame held mid-way %lu\n",
           (unsigned long)refused_credit_, (unsigned long)refused_cells_, (unsigned long)refused_downstream_,
           (unsigned long)frame_held_);
    printf("  mw_flw input held %lu cycles, replaying parked frames %lu cycles\n", (unsigned long)flw_input_held_,
           (unsigned long)flw_replay_);
    printf("  mw_flw accepted %lu cycles, stage 3 held %lu, FILL on the output %lu; output held by mw_tro %lu, "
           "mw_tro output held by mw_anc %lu, mw_ver not ready %lu, mw_rul not ready %lu, write-back not ready %lu\n",
           (unsigned long)flw_accept_, (unsigned long)s3_held_, (unsigned long)fill_out_, (unsigned long)flw_out_held_,
           (unsigned long)tro_out_held_, (unsigned long)ver_not_ready_, (unsigned long)rul_not_ready_,
           (unsigned long)ev_not_ready_);
    double frames = frames_ ? double(frames_) : 1.0;
    printf("  mw_anc sequencer: %lu items in %lu cycles, per frame %.2f with a beat, %.2f START, %.2f END, "
           "%.2f FILL, %.2f EVICT alone\n",
           (unsigned long)items_, (unsigned long)cycles_, double(beat_items_) / frames,
           double(record_items_[0]) / frames, double(record_items_[1]) / frames, double(record_items_[2]) / frames,
           double(record_items_[3]) / frames);
  }

  void set_frames(uint64_t frames) { frames_ = frames; }

 private:
  static constexpr int kReady = 12;
  static constexpr int kDispatch = 14;
  uint64_t cycles_ = 0, allocations_ = 0, previous_active_ = 0;
  uint64_t busy_sum_ = 0, busy_peak_ = 0, all_busy_ = 0;
  std::array<uint64_t, kPhases> phase_cycles_{};
  uint64_t ready_no_victim_ = 0, dispatch_dir_write_ = 0;
  uint64_t wait_list_sum_ = 0, wait_list_peak_ = 0, park_sum_ = 0, park_peak_ = 0;
  uint64_t pev_sum_ = 0, pev_peak_ = 0;
  uint64_t credit_sum_ = 0, credit_low_ = UINT64_MAX, credit_blocked_ = 0;
  uint64_t fifo_sum_ = 0, fifo_peak_ = 0;
  uint64_t refused_credit_ = 0, refused_cells_ = 0, refused_downstream_ = 0, frame_held_ = 0;
  uint64_t flw_input_held_ = 0, flw_replay_ = 0;
  uint64_t flw_out_held_ = 0, tro_out_held_ = 0, ver_not_ready_ = 0, rul_not_ready_ = 0, ev_not_ready_ = 0;
  uint64_t fill_out_ = 0, s3_held_ = 0, flw_accept_ = 0;
  uint64_t items_ = 0, beat_items_ = 0, frames_ = 0;
  std::array<uint64_t, 8> record_items_{};
};

}  // namespace tb
