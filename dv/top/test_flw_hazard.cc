// Flow-table hazards at the top: relocation, the deferred-queue bound and handler generations

#include "../model/table/mw_table_model.h"

namespace flw_hazard {

using flow_tests::bring_up_rules;
using flow_tests::directory_field;
using flow_tests::finish_checks;
using flow_tests::flow_rules;
using flow_tests::LinkOrder;
using flow_tests::random_flow;
using flow_tests::ref_key;
using flow_tests::segment;

constexpr uint32_t kIdleTimeout = 0x001C, kCloseTimeout = 0x0020, kAgingRate = 0x0024, kHoldTimeout = 0x0018;
constexpr int kFlwHit = 10, kFlwPark = 15, kFlwTableFull = 13, kFlwStash = 17;

// runs until the MAC is idle and every expected frame has left, then a little longer so that
// directory writes and their B responses are done
void settle(Bench& bench, Scoreboard& board, const std::string& step, uint64_t after = 800) {
  uint64_t start = bench.cycle();
  while ((!bench.mac.idle() || bench.egress.frames.size() < board.passes()) && bench.cycle() - start < 200000) {
    bench.run(32);
    if (bench.top()->irq) bench.service_alerts();
  }
  if (!bench.mac.idle() || bench.egress.frames.size() < board.passes())
    throw std::runtime_error("the frames of " + step + " did not leave within 200,000 cycles");
  bench.run(after);
}

// the egress frame equal to a frame sent, searched from the back
const tb::EgressFrame* egress_of(Bench& bench, const std::vector<uint8_t>& frame) {
  for (size_t i = bench.egress.frames.size(); i-- > 0;)
    if (bench.egress.frames[i].bytes == frame) return &bench.egress.frames[i];
  return nullptr;
}

// ---------------------------------------------------------------------------------------------
// Relocation and move-back on the build with 64 slots and 4 stash entries. Flows whose two
// buckets both lie in eight hot buckets are opened one at a time until the stash is full, and
// the directory is compared with the table model after each. Rounds of flows outside the hot
// buckets push every hot flow out of the cache. A hot flow that finds both buckets and the
// stash full then forces a relocation, and the moved resident's next frame must be read from
// its new way with its stream intact. At the end the aging engine clears the hot buckets, and
// each stash flow must move back with its context copied.

int test_relocate(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
#if !defined(MW_TOP_SLOTS) || !defined(MW_TOP_STASH)
  bench.failures.add("this testbench is built for the full-size table, and the run needs the build of top-small-build");
  return finish(bench, "relocate");
#else
  const uint32_t slots = MW_TOP_SLOTS;
  const int stash_entries = MW_TOP_STASH;
  const int relocations_wanted = 3;
  Scoreboard board(bench, spec_config());
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    layout.buckets_log2 = 8;
    const uint32_t buckets = 1u << layout.buckets_log2;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "relocate");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kTickDiv, 500);
    bench.write(kIdleTimeout, 0xFFFF);
    bench.write(kCloseTimeout, 0xFFFF);
    bench.write(kAgingRate, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    mw_table::FlowTable table(layout.buckets_log2, stash_entries, slots);
    struct Tracked {
      TcpFlow flow;
      mw_ref::FlowHashes hashes;
    };
    std::vector<Tracked> flows;
    auto hashes_of = [&](const TcpFlow& f) { return mw_ref::flow_hashes(ref_key(f), layout.buckets_log2, slots); };
    auto fail = [&](const std::string& text) {
      if (bench.failures.lines.size() < 40) bench.failures.add(text);
    };

    std::set<uint32_t> hot;
    while (hot.size() < 8) hot.insert(uint32_t(rng() % buckets));
    auto hot_flow = [&]() {
      while (true) {
        TcpFlow f = random_flow(rng, 82);
        mw_ref::FlowHashes h = hashes_of(f);
        if (h.bucket_a != h.bucket_b && hot.count(h.bucket_a) && hot.count(h.bucket_b)) return f;
      }
    };

    // the directory in DRAM against the table model, way by way
    auto compare = [&](const std::string& step) {
      int reported = 0;
      for (uint32_t b = 0; b < buckets; b++) {
        std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
        for (int w = 0; w < 4; w++) {
          const mw_table::Way& want = table.line(b)[size_t(w)];
          bool valid = directory_field(line, w, 0, 1);
          bool same = valid == (want.flow >= 0);
          // A flow whose two buckets are one may record that bucket as its other, which no
          // relocation takes either.
          if (same && valid) {
            bool marked = directory_field(line, 0, 265 + w, 1);
            uint64_t other = directory_field(line, 0, 177 + 22 * w, 22);
            bool other_same = want.records_other ? marked && other == want.other : !marked || other == b;
            same = directory_field(line, w, 1, 32) == want.fingerprint && directory_field(line, w, 33, 11) == want.set &&
                   other_same;
          }
          if (!same && reported++ < 4) {
            char text[240];
            snprintf(text, sizeof text,
                     "after %s: bucket %u way %d holds %s fingerprint %08lx, the model has flow %d fingerprint %08x "
                     "other bucket %u",
                     step.c_str(), b, w, valid ? "valid" : "no flow", (unsigned long)directory_field(line, w, 1, 32),
                     want.flow, want.fingerprint, want.other);
            fail(text);
          }
        }
      }
    };

    // the flow index that the START of each flow's frames carried last on the link
    std::map<mw::FlowKey, uint32_t> index_seen;
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (t.record && t.type == tb::link::kRecStart && t.field(tb::link::kStFlowPkt, 1))
        index_seen[tb::link_key(t)] = t.flow;
    };
    auto key_of = [&](size_t id) {
      std::vector<uint8_t> frame = tcp_frame(flows[id].flow, 60, rng, 0x02);
      flows[id].flow.seq--;
      return mw::parse_frame(frame.data(), frame.size(), spec_config()).key;
    };

    // one flow opened with a SYN and a data frame
    auto open = [&](size_t id) {
      board.send(tcp_frame(flows[id].flow, 60, rng, 0x02));
      board.send(tcp_frame(flows[id].flow, 120, rng));
      table.touch(int(id), flows[id].hashes.set);
    };

    // four flows outside the hot buckets in every cache set, with no two on one bucket, so that
    // their order inside the round cannot change where they go
    auto cold_round = [&]() {
      std::set<uint32_t> used;
      std::vector<size_t> round;
      for (uint32_t set = 0; set < slots / 4; set++)
        for (int k = 0; k < 4; k++)
          for (int tries = 0;; tries++) {
            if (tries > 200000) throw std::runtime_error("no room for a flow of the cache round");
            TcpFlow f = random_flow(rng, 82);
            mw_ref::FlowHashes h = hashes_of(f);
            if (h.set != set || hot.count(h.bucket_a) || hot.count(h.bucket_b) || used.count(h.bucket_a) ||
                used.count(h.bucket_b))
              continue;
            if (table.insert(int(flows.size()), h, false).kind != mw_table::Placement::Kind::kBucket) continue;
            used.insert(h.bucket_a);
            used.insert(h.bucket_b);
            table.insert(int(flows.size()), h, true);
            round.push_back(flows.size());
            flows.push_back({f, h});
            break;
          }
      for (size_t id : round) {
        board.send(tcp_frame(flows[id].flow, 60, rng, 0x02));
        table.touch(int(id), flows[id].hashes.set);
      }
      settle(bench, board, "a cache round");
      compare("a cache round");
    };

    // hot flows one at a time until the stash is full
    for (int tries = 0; table.stashed() < size_t(stash_entries); tries++) {
      if (tries > 4000) throw std::runtime_error("the hot buckets did not fill the stash");
      TcpFlow f = hot_flow();
      mw_ref::FlowHashes h = hashes_of(f);
      mw_table::Placement place = table.insert(int(flows.size()), h, false);
      if (place.kind != mw_table::Placement::Kind::kBucket && place.kind != mw_table::Placement::Kind::kStash) continue;
      table.insert(int(flows.size()), h, true);
      flows.push_back({f, h});
      open(flows.size() - 1);
      settle(bench, board, "a hot flow");
      compare("hot flow " + std::to_string(flows.size() - 1));
    }
    size_t hot_flows = flows.size();
    uint64_t stash_count = bench.counter(kFlwStash);
    printf("%zu hot flows in buckets", hot_flows);
    for (uint32_t b : hot) printf(" %u (%d ways)", b, table.valid(b));
    printf(", %zu in the stash, FLW_STASH %lu\n", table.stashed(), (unsigned long)stash_count);
    if (stash_count != uint64_t(stash_entries))
      fail("FLW_STASH " + std::to_string(stash_count) + " once the model's stash is full, " +
           std::to_string(stash_entries) + " expected");

    // relocations, each after a cache round, and the moved flow's next frame
    int relocations = 0;
    for (int r = 0; r < relocations_wanted; r++) {
      cold_round();
      TcpFlow f;
      mw_ref::FlowHashes h;
      mw_table::Placement place;
      int tries = 0;
      for (; tries < 20000; tries++) {
        f = hot_flow();
        h = hashes_of(f);
        place = table.insert(int(flows.size()), h, false);
        if (place.kind == mw_table::Placement::Kind::kRelocated) break;
      }
      if (place.kind != mw_table::Placement::Kind::kRelocated) {
        if (!relocations) fail("no hot flow finds a resident that can move, so relocation is not reached");
        break;
      }
      table.insert(int(flows.size()), h, true);
      flows.push_back({f, h});
      size_t moved = size_t(place.moved);
      uint32_t moved_index = place.moved_to * 4 + uint32_t(place.moved_way);
      printf("flow %zu goes to bucket %u way %d, moving flow %zu to bucket %u way %d\n", flows.size() - 1, place.bucket,
             place.way, moved, place.moved_to, place.moved_way);
      auto context = [&](uint32_t index) {
        std::array<std::array<uint8_t, 64>, 2> beats;
        for (int beat = 0; beat < 2; beat++)
          beats[size_t(beat)] = bench.dram.read_line((layout.ctx >> 6) + uint64_t(index) * 2 + uint64_t(beat));
        return beats;
      };
      std::array<std::array<uint8_t, 64>, 2> before = context(place.bucket * 4 + uint32_t(place.way));
      size_t inserted = flows.size() - 1;
      open(inserted);
      settle(bench, board, "a relocation");
      compare("the relocation by flow " + std::to_string(inserted));
      if (context(moved_index) != before)
        fail("the context of relocated flow " + std::to_string(moved) + " at index " + std::to_string(moved_index) +
             " differs from the one at its old index");
      auto seen_new = index_seen.find(key_of(inserted));
      uint32_t inserted_index = place.bucket * 4 + uint32_t(place.way);
      if (seen_new == index_seen.end() || seen_new->second != inserted_index)
        fail("the frames of flow " + std::to_string(inserted) + " carry flow index " +
             (seen_new == index_seen.end() ? std::string("none") : std::to_string(seen_new->second)) +
             ", the way it took from the relocated flow is " + std::to_string(inserted_index));
      relocations++;

      board.send(tcp_frame(flows[moved].flow, 200, rng));
      table.touch(int(moved), flows[moved].hashes.set);
      settle(bench, board, "the moved flow's frame");
      auto seen = index_seen.find(key_of(moved));
      if (seen == index_seen.end() || seen->second != moved_index)
        fail("the frame of relocated flow " + std::to_string(moved) + " carries flow index " +
             (seen == index_seen.end() ? std::string("none") : std::to_string(seen->second)) + ", its new way is " +
             std::to_string(moved_index));
    }
    uint64_t table_full = bench.counter(kFlwTableFull);
    if (table_full) fail("FLW_TABLE_FULL " + std::to_string(table_full) + " where the model places every flow");

    // Move-back. Every stash flow is out of the cache and has no held segment or set line, so
    // the first visit that clears a way of one of its buckets should move it. Each added way
    // must be a stash flow of that bucket in a way the same write cleared, with its context
    // copied from its stash entry.
    cold_round();
    std::vector<std::array<std::array<uint8_t, 64>, 2>> stash_contexts(static_cast<size_t>(stash_entries));
    for (int e = 0; e < stash_entries; e++)
      for (int beat = 0; beat < 2; beat++)
        stash_contexts[size_t(e)][size_t(beat)] = bench.dram.read_line((layout.stash >> 6) + uint64_t(e) * 2 + beat);
    std::vector<int> stash_flows = table.stash();
    std::vector<std::array<uint8_t, 64>> shadow(buckets);
    for (uint32_t b = 0; b < buckets; b++) shadow[b] = bench.dram.read_line((layout.dir >> 6) + b);
    int moves = 0, aged = 0;
    auto line_change = [&](uint32_t b, const std::array<uint8_t, 64>& before, const std::array<uint8_t, 64>& after) {
      std::vector<int> cleared;
      for (int w = 0; w < 4; w++) {
        bool was = directory_field(before, w, 0, 1), is = directory_field(after, w, 0, 1);
        bool same_flow = was && is && directory_field(before, w, 1, 43) == directory_field(after, w, 1, 43);
        if (was && !same_flow) {
          int flow = table.line(b)[size_t(w)].flow;
          if (flow < 0) {
            fail("bucket " + std::to_string(b) + " way " + std::to_string(w) + " is cleared, the model has no flow there");
            continue;
          }
          table.remove(flow);
          cleared.push_back(w);
          aged++;
        }
      }
      for (int w = 0; w < 4; w++) {
        bool was = directory_field(before, w, 0, 1), is = directory_field(after, w, 0, 1);
        bool same_flow = was && is && directory_field(before, w, 1, 43) == directory_field(after, w, 1, 43);
        if (!is || same_flow) continue;
        int flow = -1;
        for (int s : table.stash())
          if (flows[size_t(s)].hashes.fingerprint == directory_field(after, w, 1, 32) &&
              flows[size_t(s)].hashes.set == directory_field(after, w, 33, 11))
            flow = s;
        if (flow < 0 || !table.move_back(flow, b, w)) {
          fail("bucket " + std::to_string(b) + " way " + std::to_string(w) +
               " gains a flow that is not a stash flow of that bucket");
          continue;
        }
        if (cleared.empty() || w != cleared.front())
          fail("stash flow " + std::to_string(flow) + " moves back into way " + std::to_string(w) + " of bucket " +
               std::to_string(b) + ", which is not the first way the visit cleared");
        std::array<std::array<uint8_t, 64>, 2> copied;
        for (int beat = 0; beat < 2; beat++)
          copied[size_t(beat)] = bench.dram.read_line((layout.ctx >> 6) + uint64_t(b * 4 + uint32_t(w)) * 2 + beat);
        if (std::find(stash_contexts.begin(), stash_contexts.end(), copied) == stash_contexts.end())
          fail("the context of stash flow " + std::to_string(flow) + " at its new index " + std::to_string(b * 4 + w) +
               " equals no stash entry's context");
        printf("stash flow %d moves back into bucket %u way %d\n", flow, b, w);
        moves++;
      }
    };
    bench.on_cycle = [&]() {
      if (bench.cycle() % 4) return;
      for (uint32_t b = 0; b < buckets; b++) {
        std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
        if (line != shadow[b]) {
          line_change(b, shadow[b], line);
          shadow[b] = line;
        }
      }
    };
    bench.write(kIdleTimeout, 4);
    bench.write(kCloseTimeout, 4);
    bench.write(kAgingRate, 16);
    // 16 buckets a tick walk the table in 16 ticks of 500 cycles
    bench.run(6 * 16 * 500);
    bench.write(kAgingRate, 0);
    bench.run(4000);
    bench.on_cycle = nullptr;

    printf("%d relocations, %d ways aged, %d of %zu stash flows moved back\n", relocations, aged, moves,
           stash_flows.size());
    printf("RESULT relocate_relocations %d\nRESULT relocate_move_backs %d\n", relocations, moves);
    if (!moves) fail("no stash flow moved back, so move-back was not reached");
    for (int s : stash_flows)
      if (table.in_stash(s))
        fail("stash flow " + std::to_string(s) + " did not move back although every visit of its buckets cleared ways");
    finish_checks(bench, board, 200000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "relocate");
#endif
}

// ---------------------------------------------------------------------------------------------
// Deferred-queue bound. A flow holds a segment, DRAM reads are slowed to 4,000 cycles, and 100
// new flows take every handler that misses may take. The gap filler then starts a drain whose
// DRAIN_MARK finds the flow's way without a handler, while 60 more in-order segments of the
// flow follow. Every frame must leave once, in order, as the model decides it.

int test_defer_bound(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, flow_tests::hold_config(0));
  board.model().config().hold_timeout = 0;
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "defer-bound");
    board.model().load_rules(image.rules);
    bench.write(kHoldTimeout, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    TcpFlow draining = random_flow(rng, 80);
    uint32_t draining_set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(draining)));
    board.send(tcp_frame(draining, 60, rng, 0x02));
    uint32_t next = draining.seq;
    board.send(segment(draining, next, flow_tests::filler(100, rng)));
    settle(bench, board, "the opening");
    board.send(segment(draining, next + 200, flow_tests::filler(100, rng)));
    settle(bench, board, "the hold", 2000);

    bench.dram.latency = 4000;
    std::set<uint32_t> sets = {draining_set};
    for (int k = 0; k < 100; k++) {
      TcpFlow f;
      uint32_t set;
      do {
        f = random_flow(rng, 82);
        set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)));
      } while (sets.count(set));
      sets.insert(set);
      board.send(tcp_frame(f, 60, rng, 0x02));
    }
    while (!bench.mac.idle()) bench.run(16);
    bench.run(300);

    board.send(segment(draining, next + 100, flow_tests::filler(100, rng)));
    for (int k = 0; k < 60; k++) board.send(segment(draining, next + 300 + 100 * uint32_t(k), flow_tests::filler(100, rng)));
    finish_checks(bench, board, 400000, &link);
    printf("RESULT defer_bound_cycles %lu\n", (unsigned long)bench.cycle());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "defer-bound");
}

// ---------------------------------------------------------------------------------------------
// A drain mark while the handlers held back for marks are still releasing. In each trial four
// flows start drains at once and send 30 more segments each, which park on their drain
// handlers. New flows then take every other handler behind 4,000-cycle DRAM reads. Once the
// four re-injected frames have passed the mw_ver to mw_rul link, a fifth flow closes its gap
// after a delay that differs from trial to trial, so that its mark comes while the four lists
// are replayed, and sends 40 more segments at once. Egress takes a beat in two cycles, which
// keeps the release going. Every frame must leave once and in order with no assertion. The
// testbench cannot see whether the fifth mark had to wait.

int test_defer_release(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, flow_tests::hold_config(0));
  board.model().config().hold_timeout = 0;
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  const uint64_t delays[] = {0, 40, 120, 300, 700};
  try {
    mwc::Image image;
    tb::DramLayout layout;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "defer-release");
    board.model().load_rules(image.rules);
    bench.write(kHoldTimeout, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    std::set<uint32_t> sets;
    auto new_flow = [&](uint16_t dport) {
      while (true) {
        TcpFlow f = random_flow(rng, dport);
        uint32_t set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)));
        if (sets.insert(set).second) return f;
      }
    };

    // re-injected STARTs seen on the link
    size_t reinjected = 0;
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (t.record && t.type == tb::link::kRecStart && t.field(tb::link::kStReinj, 1)) reinjected++;
    };

    for (uint64_t delay : delays) {
      bench.dram.latency = 160;
      bench.egress.ready_probability = 1.0;
      std::vector<TcpFlow> drains;
      std::vector<uint32_t> next;
      for (int k = 0; k < 5; k++) {
        drains.push_back(new_flow(80));
        board.send(tcp_frame(drains.back(), 60, rng, 0x02));
        next.push_back(drains.back().seq);
        board.send(segment(drains.back(), next.back(), flow_tests::filler(100, rng)));
      }
      settle(bench, board, "the openings");
      for (int k = 0; k < 5; k++) board.send(segment(drains[size_t(k)], next[size_t(k)] + 200, flow_tests::filler(100, rng)));
      settle(bench, board, "the holds", 2000);

      // four drains with long lists behind their marks
      bench.dram.latency = 4000;
      size_t reinjected_before = reinjected;
      for (int k = 0; k < 4; k++) board.send(segment(drains[size_t(k)], next[size_t(k)] + 100, flow_tests::filler(100, rng)));
      for (int j = 0; j < 30; j++)
        for (int k = 0; k < 4; k++)
          board.send(segment(drains[size_t(k)], next[size_t(k)] + 300 + 100 * uint32_t(j), flow_tests::filler(100, rng)));
      while (!bench.mac.idle()) bench.run(16);
      bench.run(1500);

      for (int k = 0; k < 100; k++) {
        TcpFlow miss = new_flow(82);
        board.send(tcp_frame(miss, 60, rng, 0x02));
      }
      while (!bench.mac.idle()) bench.run(16);
      bench.egress.ready_probability = 0.5;
      uint64_t begun = bench.cycle();
      while (reinjected < reinjected_before + 4 && bench.cycle() - begun < 40000) bench.run(8);
      if (reinjected < reinjected_before + 4) throw std::runtime_error("the four re-injected frames did not pass the link");
      bench.run(delay);

      TcpFlow& last = drains[4];
      board.send(segment(last, next[4] + 100, flow_tests::filler(100, rng)));
      for (int j = 0; j < 40; j++) board.send(segment(last, next[4] + 300 + 100 * uint32_t(j), flow_tests::filler(100, rng)));
      settle(bench, board, "the trial with delay " + std::to_string(delay), 6000);
    }
    bench.egress.ready_probability = 1.0;
    finish_checks(bench, board, 400000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "defer-release");
}

// ---------------------------------------------------------------------------------------------
// Handler generation wrap. A flow opens with a miss and stays cached. Then 24 rounds each send
// 64 new flows in 64 other cache sets, and DRAM reads of 3,000 cycles keep every handler they
// take busy past the round's last SYN, so each round moves the generation of every handler in
// use on by one. While the round's misses wait for their directory reads, the cached flow sends
// five frames 500 cycles apart. Each is a hit, so FLW_HIT must rise by exactly five a round,
// and each verdict must come within the specification's 256 cycles of the frame's last byte.
// Probing five times a round still finds the wrap when the handlers are not taken in turn.
// In gen-wrap-drain the flow first drains a held segment, so that its way names a drain
// handler, and the rounds recycle that one.

int test_gen_wrap(const Args& args) {
  const bool drained = args.test == "gen-wrap-drain";
  const std::string name = args.test;
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  board.model().config().hold_timeout = 0;
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  const int rounds = 24, probes = 5;
  const uint64_t latency_limit = 256;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, name);
    board.model().load_rules(image.rules);
    bench.write(kAgingRate, 0);
    bench.write(kHoldTimeout, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    TcpFlow cached = random_flow(rng, 82);
    uint32_t cached_set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(cached)));
    board.send(tcp_frame(cached, 60, rng, 0x02));
    settle(bench, board, "the cached flow's miss", 4000);

    // with a drain, the way names the drain handler rather than the miss handler
    if (drained) {
      uint32_t next = cached.seq;
      board.send(segment(cached, next, flow_tests::filler(100, rng)));
      board.send(segment(cached, next + 200, flow_tests::filler(100, rng)));
      settle(bench, board, "the hold", 2000);
      board.send(segment(cached, next + 100, flow_tests::filler(100, rng)));
      settle(bench, board, "the drain", 4000);
      cached.seq = next + 300;
    }

    int late_rounds = 0, parked_rounds = 0;
    uint64_t slowest = 0;
    for (int round = 1; round <= rounds; round++) {
      bench.dram.latency = 3000;
      uint64_t hits = bench.counter(kFlwHit), parks = bench.counter(kFlwPark);
      std::set<uint32_t> sets = {cached_set};
      for (int k = 0; k < 64; k++) {
        TcpFlow f;
        uint32_t set;
        do {
          f = random_flow(rng, 82);
          set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)));
        } while (sets.count(set));
        sets.insert(set);
        board.send(tcp_frame(f, 60, rng, 0x02));
      }
      while (!bench.mac.idle()) bench.run(16);
      bench.run(300);

      std::vector<std::pair<uint64_t, std::vector<uint8_t>>> sent;
      for (int p = 0; p < probes; p++) {
        std::vector<uint8_t> frame = tcp_frame(cached, 200, rng);
        sent.push_back({board.send(frame), frame});
        bench.run(500);
      }
      settle(bench, board, "round " + std::to_string(round), 4000);

      uint64_t hit_rise = bench.counter(kFlwHit) - hits, park_rise = bench.counter(kFlwPark) - parks;
      bool late = false;
      for (const auto& [id, frame] : sent) {
        const tb::EgressFrame* out = egress_of(bench, frame);
        if (!out || id >= bench.mac.end_cycle.size()) continue;
        uint64_t waited = out->last_cycle - bench.mac.end_cycle[id];
        slowest = std::max(slowest, waited);
        if (waited > latency_limit) {
          late = true;
          bench.failures.add("round " + std::to_string(round) + ": frame " + std::to_string(id) +
                             " of the cached flow left " + std::to_string(waited) + " cycles after its last byte");
        }
      }
      if (hit_rise != uint64_t(probes)) {
        parked_rounds++;
        bench.failures.add("round " + std::to_string(round) + ": FLW_HIT rose by " + std::to_string(hit_rise) + " for " +
                           std::to_string(probes) + " frames of the cached flow (FLW_PARK by " +
                           std::to_string(park_rise) + ")");
      }
      late_rounds += late;
    }
    printf("slowest verdict of the cached flow: %lu cycles after its last byte\n", (unsigned long)slowest);
    printf("RESULT gen_wrap_parked_rounds %d\nRESULT gen_wrap_late_rounds %d\n", parked_rounds, late_rounds);
    finish_checks(bench, board, 400000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, name);
}

// ---------------------------------------------------------------------------------------------
// Frame right behind its handler's last parked frame. Each trial opens a new flow with a SYN
// and one 64-byte frame, which parks on the flow's handler. The flow's third frame is offered
// a chosen number of cycles after the handler's first directory read is taken, and the sweep
// of that offset over 80 cycles brings the third START to the lookup before, at and after the
// cycle that follows the replayed END (offsets near 130 with 160-cycle DRAM reads). Every frame must leave once and in order, and the run fails unless
// some third frame reached the mw_ver to mw_rul link within a few cycles of the replayed one.

int test_replay_tail(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  const uint64_t first_offset = 100, offsets = 80, close_gap = 8;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "replay-tail");
    board.model().load_rules(image.rules);
    bench.write(kAgingRate, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    // the cycle of the first directory read of the watched buckets
    uint64_t line_a = 0, line_b = 0, read_cycle = 0;
    bench.on_cycle = [&]() {
      Vmw_top* top = bench.top();
      if (read_cycle || !(top->m_axi_dram_arvalid && top->m_axi_dram_arready)) return;
      uint64_t line = top->m_axi_dram_araddr >> 6;
      if (line == line_a || line == line_b) read_cycle = bench.cycle();
    };

    // cycle of each START of the trial's flow on the link
    mw::FlowKey watched;
    std::vector<uint64_t> starts;
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (t.record && t.type == tb::link::kRecStart && t.field(tb::link::kStFlowPkt, 1) && tb::link_key(t) == watched)
        starts.push_back(t.cycle);
    };

    std::set<uint32_t> sets;
    int close = 0;
    for (uint64_t offset = first_offset; offset < first_offset + offsets; offset++) {
      TcpFlow f;
      mw_ref::FlowHashes h;
      do {
        f = random_flow(rng, 82);
        h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      } while (sets.count(h.set));
      sets.insert(h.set);
      line_a = (layout.dir >> 6) + h.bucket_a;
      line_b = (layout.dir >> 6) + h.bucket_b;
      read_cycle = 0;
      starts.clear();
      std::vector<uint8_t> syn = tcp_frame(f, 60, rng, 0x02);
      watched = mw::parse_frame(syn.data(), syn.size(), spec_config()).key;
      board.send(syn);
      board.send(tcp_frame(f, 64, rng));
      uint64_t begun = bench.cycle();
      while (!read_cycle && bench.cycle() - begun < 20000) bench.run(1);
      if (!read_cycle) throw std::runtime_error("no directory read of a new flow within 20,000 cycles");
      while (bench.cycle() < read_cycle + offset) bench.run(1);
      board.send(tcp_frame(f, 64, rng));
      settle(bench, board, "offset " + std::to_string(offset), 300);
      if (starts.size() == 3) {
        uint64_t gap = starts[2] - starts[1];
        close += gap <= close_gap;
        if (getenv("MW_TRACE_REPLAY"))
          printf("offset %lu: link STARTs of the second and third frame %lu and %lu cycles after the first\n",
                 (unsigned long)offset, (unsigned long)(starts[1] - starts[0]), (unsigned long)(starts[2] - starts[0]));
      }
    }
    bench.on_cycle = nullptr;
    printf("RESULT replay_tail_close %d of %lu offsets\n", close, (unsigned long)offsets);
    if (!close)
      bench.failures.add("no third frame reached the link within " + std::to_string(close_gap) +
                         " cycles of the replayed frame, so the case was not made");
    finish_checks(bench, board, 200000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "replay-tail");
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "relocate") return test_relocate(args);
  if (args.test == "defer-bound") return test_defer_bound(args);
  if (args.test == "gen-wrap" || args.test == "gen-wrap-drain") return test_gen_wrap(args);
  if (args.test == "defer-release") return test_defer_release(args);
  if (args.test == "replay-tail") return test_replay_tail(args);
  return -1;
}

}  // namespace flw_hazard
