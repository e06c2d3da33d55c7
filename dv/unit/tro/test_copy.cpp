// mw_tro: ST_TRO_COPY on the re-injected copy of a frame that a split pass held
#include <cstdio>
#include <string>
#include <vector>

#include "Vmw_tro.h"
#include "tro_bench.h"
#include "verilated.h"

namespace {

using namespace tro_bench;

// Split resend under fail closed. Next at 600 with 650 to 699 held, a resend
// of 600 to 749 is split. The drain sends the held copy (no mark) and then
// the frame, whose copy carries ST_TRO_COPY. Packets of the flow deferred
// behind the drain, one of them a second copy of the resend with the same
// sequence number and length, carry neither bit.
void split_phase(Harness &h) {
  h.begin_phase(1000);
  h.fail_mode = 1;
  const unsigned s = 0, f = 0xA00;
  h.fill(s, f);
  Seg held{650, 50, 100, 104}, resend{600, 150, 110, 204};
  h.packet(s, f, Seg{500, 100, 105, 154});
  h.packet(s, f, held);
  h.packet(s, f, resend);
  // Both reach mw_tro while the drain runs
  h.packet(s, f, Seg{750, 50, 115, 104});
  h.packet(s, f, Seg{600, 150, 120, 204});
  h.run(400);
  h.expect_slot_start(s, 2, 600, kScan, 0, 50, "split: pass 1 scans up to the held entry");
  h.expect_frames(0, {held, resend}, "split: held copy, then the frame");
  h.expect_marks(s, "--s", "split: before the copies");
  h.reinject(s, f, held);
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 3, 650, kScan, 0, 50, "split: held copy in order");
  h.expect_slot_start(s, 4, 600, kScan, 100, 50, "split: copy scanned after the held copy");
  h.expect_slot_start(s, 5, 750, kScan, 0, 50, "split: deferred packet after the copy");
  h.expect_slot_start(s, 6, 600, kNoscan, 0, 0, "split: deferred second resend is old data");
  h.expect_marks(s, "--s-c--", "split");
  h.packet(s, f, Seg{800, 50, 125, 104});
  h.run(100);
  h.expect_marks(s, "--s-c---", "split: later packet");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split: one drain");
}

// A copy split again under fail open. With 650 to 699 and 750 to 799 held, a
// resend of 600 to 849 is split, its copy is split again behind the first held
// copy, and the extended drain brings the second held copy and then the frame
// once more. Both copies of the frame carry the bit, the second one without
// ST_TRO_SPLIT.
void split_again_phase(Harness &h) {
  h.begin_phase(1200);
  h.fail_mode = 0;
  const unsigned s = 1, f = 0xA01;
  h.fill(s, f);
  Seg one{650, 50, 130, 104}, two{750, 50, 135, 104}, resend{600, 250, 145, 304};
  h.packet(s, f, Seg{500, 100, 140, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, resend);
  h.packet(s, f, Seg{850, 50, 150, 104});
  h.run(400);
  h.expect_slot_start(s, 3, 600, kScan, 0, 50, "split again: pass 1");
  h.expect_frames(0, {one, two, resend}, "split again: first drain");
  h.reinject(s, f, one);
  Seg two_again = h.reinject(s, f, two);
  Seg resend_again = h.reinject(s, f, resend);
  h.run(400);
  h.expect_slot_start(s, 4, 650, kScan, 0, 50, "split again: first held copy in order");
  h.expect_slot_start(s, 5, 750, kHold, 0, 0, "split again: second held copy held again");
  h.expect_slot_start(s, 6, 600, kScan, 100, 50, "split again: pass 2 splits again");
  h.expect_frames(3, {two_again, resend_again}, "split again: extended drain");
  h.reinject(s, f, two_again);
  h.reinject(s, f, resend_again);
  h.run(200);
  h.expect_slot_start(s, 7, 750, kScan, 0, 50, "split again: second held copy in order");
  h.expect_slot_start(s, 8, 600, kScan, 200, 50, "split again: pass 3 scans the rest");
  h.expect_slot_start(s, 9, 850, kScan, 0, 50, "split again: deferred packet");
  h.expect_marks(s, "---s--b-c-", "split again");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split again: one drain, extended");
}

// Drains without a split: a gap closer's drain, and a hold-timeout FLUSH's
// drain under fail open. No START carries the bit.
void no_split_phase(Harness &h) {
  h.begin_phase(1400);
  h.fail_mode = 0;
  const unsigned s = 2, f = 0xA02;
  h.fill(s, f);
  Seg a{1200, 100, 160, 154}, b{1300, 50, 165, 104};
  h.packet(s, f, Seg{1000, 100, 170, 154});
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.packet(s, f, Seg{1100, 100, 175, 154});
  h.packet(s, f, Seg{1350, 50, 180, 104});
  h.run(400);
  h.expect_frames(0, {a, b}, "no split: gap closer's drain");
  h.reinject(s, f, a);
  h.reinject(s, f, b);
  h.run(200);
  h.expect_slot_start(s, 4, 1200, kScan, 0, 100, "no split: first held copy");
  h.expect_slot_start(s, 6, 1350, kScan, 0, 50, "no split: deferred packet");
  h.expect_marks(s, "-------", "no split: gap closer");

  Seg c{1500, 50, 185, 104}, d{1600, 50, 190, 104};
  h.packet(s, f, c);
  h.packet(s, f, d);
  h.run(100);
  h.flushes.clear();
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != f) h.fail("no split: flush request");
  h.flush(s, f);
  h.run(300);
  h.timeout = 0;
  h.expect_frames(2, {c, d}, "no split: timeout drain");
  h.reinject(s, f, c);
  h.reinject(s, f, d);
  h.run(200);
  h.expect_slot_start(s, 9, 1500, kScan, 0, 50, "no split: first frame of the timeout drain");
  h.expect_marks(s, "-----------", "no split: timeout drain");
}

// A resend over held bytes at next while every drain entry is taken waits
// (dropped). Once an entry is free, its next copy has nothing to scan in pass
// 1, so the frame is a plain hold (no ST_TRO_SPLIT) whose END starts the
// drain, and its copy, which comes back last, carries no mark either
void plain_hold_phase(Harness &h) {
  h.begin_phase(1600);
  h.fail_mode = 1;
  std::vector<Seg> busy = h.take_drain_entries(0x700, 3400, "plain hold");
  const unsigned s = 12, f = 0x710;
  h.fill(s, f);
  Seg one{3200, 100, 3500, 154}, two{3300, 50, 3505, 104}, resend{3100, 300, 3520, 354};
  Seg again{3100, 300, 3525, 354};
  h.packet(s, f, Seg{3000, 100, 3510, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, Seg{3100, 100, 3515, 154});
  h.packet(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 4, 3100, kDrop, 0, 0, "plain hold: waits for a drain entry");
  h.reinject(8, 0x700, busy[0]);
  h.run(50);
  h.packet(s, f, again);
  h.run(600);
  h.expect_slot_start(s, 5, 3100, kHold, 0, 0, "plain hold: entry at next");
  h.expect_frames(4, {one, two, again}, "plain hold: held entries, then the frame");
  h.reinject(s, f, one);
  h.reinject(s, f, two);
  h.reinject(s, f, again);
  h.run(200);
  h.expect_slot_start(s, 8, 3100, kScan, 250, 50, "plain hold: the frame after the held copies");
  h.expect_marks(s, "---------", "plain hold");
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x700 + k, busy[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++) h.expect_marks(8 + k, "----", "plain hold: busy flow " + std::to_string(k));
}

// DRAM read errors on held frames. mw_tro_rij counts the error and sends the
// frame on with whatever data came back, so what mw_prs and mw_flw make of it
// is open. Here the first frame of a split drain comes back with its sequence
// number garbled, then is lost to a frame without a slot, and last the split
// frame itself is read with an error and comes back whole. The mark goes on the
// split frame's copy every time and on nothing else.
void read_error_phase(Harness &h) {
  h.begin_phase(1800);
  h.fail_mode = 1;

  // Garbled sequence number, same slot
  const unsigned s = 3, f = 0xA03;
  h.fill(s, f);
  Seg held{650, 50, 200, 104}, resend{600, 150, 205, 204};
  h.packet(s, f, Seg{500, 100, 210, 154});
  h.packet(s, f, held);
  h.read_error_on(held);
  unsigned read_errors = h.hold_count[5];
  h.packet(s, f, resend);
  h.run(400);
  h.expect_frames(0, {held, resend}, "read error: drain");
  if (h.hold_count[5] == read_errors) h.fail("read error: error response counted");
  Seg garbled = held;
  garbled.seq = 650 + 0x20000;
  h.reinject(s, f, garbled);
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 4, 600, kScan, 50, 100, "read error: copy scanned from next");
  h.expect_marks(s, "--s-c", "read error: garbled frame before the copy");
  if (h.msgs_of(s, kDrainEnd) != 1) h.fail("read error: drain ends");
  h.error_heads.clear();

  // The split frame itself read with an error, back in its slot
  const unsigned t = 4, g = 0xA04;
  h.fill(t, g);
  Seg t_held{650, 50, 220, 104}, t_resend{600, 150, 225, 204};
  h.packet(t, g, Seg{500, 100, 230, 154});
  h.packet(t, g, t_held);
  h.run(200);
  size_t frames = h.rij_frames.size();
  h.read_error_on(t_resend);
  h.packet(t, g, t_resend);
  h.run(400);
  h.expect_frames(frames, {t_held, t_resend}, "read error on the frame: drain");
  h.reinject(t, g, t_held);
  h.reinject(t, g, t_resend);
  h.run(200);
  h.expect_marks(t, "--s-c", "read error on the frame itself");
  h.error_heads.clear();

  // Lost: the first frame comes back as a frame without a slot. The drain of
  // slot 5 then waits for it for good, so this case goes last.
  const unsigned u = 5, k = 0xA05;
  h.fill(u, k);
  Seg u_held{650, 50, 240, 104}, u_resend{600, 150, 245, 204};
  h.packet(u, k, Seg{500, 100, 250, 154});
  h.packet(u, k, u_held);
  h.read_error_on(u_held);
  frames = h.rij_frames.size();
  h.packet(u, k, u_resend);
  h.run(400);
  h.expect_frames(frames, {u_held, u_resend}, "lost frame: drain");
  Seg lost = u_held;
  lost.flw_stat = kFlwNone;
  h.reinject(15, 0, lost);
  h.reinject(u, k, u_resend);
  h.run(200);
  h.expect_slot_start(u, 3, 600, kScan, 50, 100, "lost frame: copy scanned from next");
  h.expect_marks(u, "--sc", "lost frame");
  h.error_heads.clear();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness h(11, 30);
  h.reset(3);
  h.wait_init();

  split_phase(h);
  size_t copies = h.copies();
  split_again_phase(h);
  copies += h.copies();
  no_split_phase(h);
  copies += h.copies();
  plain_hold_phase(h);
  copies += h.copies();
  read_error_phase(h);
  copies += h.copies();
  if (copies != 6) h.fail("copies marked " + std::to_string(copies) + ", expected 6");

  h.dut->final();
  if (h.errors) {
    std::printf("FAIL test-tro-copy: %u errors\n", h.errors);
    return 1;
  }
  std::printf("PASS test-tro-copy: %llu cycles, %zu copies marked\n", (unsigned long long)h.cycle, copies);
  return 0;
}
