// Resets on the held-segment, drain, swap and mirror paths (included by top_test.cc)
namespace reset_paths {

using flow_tests::filler;
using flow_tests::random_flow;
using flow_tests::segment;

// Four flows each hold four jumbo segments behind a missing first one. With close set the gap
// closers and two more segments of each flow follow, so the held frames drain.
struct HeldFlows {
  std::vector<TcpFlow> flows;
  std::vector<uint32_t> first;

  void hold(Scoreboard& board, std::mt19937_64& rng) {
    for (int k = 0; k < 4; k++) {
      TcpFlow f = random_flow(rng, 80);
      board.send(tcp_frame(f, 60, rng, 0x02));
      first.push_back(f.seq);
      for (uint32_t j = 0; j < 4; j++) board.send(segment(f, f.seq + 100 + 8000 * j, filler(8000, rng)));
      flows.push_back(f);
    }
  }

  void close(Scoreboard& board, std::mt19937_64& rng) {
    for (size_t k = 0; k < flows.size(); k++) {
      board.send(segment(flows[k], first[k], filler(100, rng)));
      for (uint32_t n = 0; n < 2; n++) board.send(segment(flows[k], first[k] + 32100 + 60 * n, filler(60, rng)));
    }
  }
};

bool in_held_region(uint64_t address, const tb::DramLayout& layout) {
  return address >= layout.held && address < layout.held + (uint64_t(1) << 30);
}

// Each case resets in mid-operation with every input offering a transfer, then reads STATUS
// and EPOCH from the first cycle after the reset. The last bring-up runs held segments again.
int test_reset_paths(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  std::mt19937_64& rng = bench.rng;
  mw::RuleSet rules = flow_tests::flow_rules();
  mwc::Image image;
  tb::DramLayout layout;
  const char* kCases[] = {"hold move", "re-injection read", "swap with frames held and deferred"};
  int resets = 0;
  try {
    if (!flow_tests::bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "reset-paths");
    // the swap case reads the other bank, which keeps its contents through the resets
    bench.program(image.writes, ((bench.read(tb::reg::kStatus) >> 2) & 1) ^ 1);
    for (const char* name : kCases) {
      std::string where = std::string("reset at a ") + name;
      {
        Scoreboard before(bench, flow_tests::hold_config(0));
        before.model().load_rules(image.rules);
        bench.mac.mode = tb::Mac::Mode::kBurst;
        HeldFlows held;
        held.hold(before, rng);
        Vmw_top* t = bench.top();
        bool reached = false;
        if (std::string(name) == "hold move") {
          reached = bench.wait_for([&]() { return t->m_axi_dram_awvalid && in_held_region(t->m_axi_dram_awaddr, layout); },
                                   400000);
          bench.run(3);
        } else {
          if (!bench.wait_for([&]() { return bench.mac.idle(); }, 400000))
            bench.failures.add(where + ": the held segments were not taken");
          bench.run(6000);
          held.close(before, rng);
          if (std::string(name) != "re-injection read") {
            bench.wait_for([&]() { return bench.mac.idle(); }, 400000);
            bench.write(tb::reg::kControl, 1);
            if (!(bench.read(tb::reg::kStatus) & 2))
              bench.failures.add(where + ": SWAP_PENDING is not set after the swap, so the reset is not in mid-swap");
          }
          reached = bench.wait_for([&]() { return t->m_axi_dram_arvalid && in_held_region(t->m_axi_dram_araddr, layout); },
                                   400000);
          bench.run(2);
        }
        if (!reached) bench.failures.add(where + ": the DRAM traffic that marks the case was not seen");
        tb::reset_offering(bench, 16, where);
        resets++;
        bench.mac.queue.clear();
        bench.egress.frames.clear();
        bench.ring.records.clear();
      }

      // first cycle after the reset
      uint32_t status = bench.read(tb::reg::kStatus);
      if (status & 3) bench.failures.add(where + ": STATUS reads " + std::to_string(status) + " in the first access after it");
      if (bench.read(tb::reg::kEpoch) & 0xFF) bench.failures.add(where + ": EPOCH is not 0 after it");
      if (!bench.bring_up(layout, 400000)) return finish(bench, "reset-paths");
      bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
    }

    // held segments, drains and deferred packets after the last reset
    {
      Scoreboard board(bench, flow_tests::hold_config(0));
      board.model().load_rules(image.rules);
      flow_tests::LinkOrder link;
      HeldFlows held;
      held.hold(board, rng);
      for (int k = 0; k < 8; k++) {
        TcpFlow f = random_flow(rng, 80);
        board.send(tcp_frame(f, 60, rng, 0x02));
        board.send(segment(f, f.seq, "needle-one-q7" + filler(200, rng)));
      }
      held.close(board, rng);
      flow_tests::finish_checks(bench, board, 1000000, &link);
    }

    // a mirror copy being written to the host, then copies after the next bring-up
    bench.egress.frames.clear();
    bench.ring.records.clear();
    for (int round = 0; round < 2; round++) {
      mirror_tests::Run run(bench, spec_config());
      if (!mirror_tests::start_mirror(bench, run, mirror_tests::mirror_rules(), args, image))
        return finish(bench, "reset-paths");
      bench.host.w_ready = 0.3;
      bench.mac.mode = tb::Mac::Mode::kBurst;
      std::vector<TcpFlow> flows = make_flows(4, rng);
      for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, rng, 0x02));
      mirror_tests::settle(run, 100000);
      for (int i = 0; i < 4; i++)
        run.send(mirror_tests::planted(flows[size_t(i)], round ? 1200 : 9216, mirror_tests::kPassMirror, rng));
      if (round) {
        mirror_tests::settle(run, 300000);
        run.board.check_missing();
        mirror_tests::check_mirror_counters(run, mirror_tests::Expect());
        break;
      }
      uint64_t bursts = bench.host.data_bursts;
      if (!bench.wait_for([&]() { return bench.host.data_bursts >= bursts + 5; }, 200000))
        bench.failures.add("reset at a mirror copy: no copy was being written");
      tb::reset_offering(bench, 16, "reset at a mirror copy");
      resets++;
      uint32_t produced = bench.read(mirror_tests::kMirrorProd);
      if (produced != 0)
        bench.failures.add("reset at a mirror copy: MIRROR_PROD reads " + std::to_string(produced) +
                           " in the first cycle after it");
      bench.run(2000);
      bench.egress.frames.clear();
    }
    printf("RESULT reset_paths_resets %d resets\n", resets);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "reset-paths");
}

}  // namespace reset_paths
