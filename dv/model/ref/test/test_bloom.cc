// Self-test of mw_ref_bloom.h
#include "../mw_ref_bloom.h"

#include <cstdio>
#include <random>

#include "ref_check.h"

using namespace mw_ref;

static H3Table random_table(uint64_t seed) {
  std::mt19937_64 rng(seed);
  H3Table table;
  for (int c = 0; c < kAnchorClasses; ++c)
    for (int k = 0; k < kBloomHashes; ++k)
      for (int j = 0; j < kWindowBytes[c]; ++j)
        for (int b = 0; b < 8; ++b) table.q[c][k][j][b] = uint16_t(rng());
  return table;
}

static bool same_table(const H3Table& a, const H3Table& other) {
  for (int c = 0; c < kAnchorClasses; ++c)
    for (int k = 0; k < kBloomHashes; ++k)
      for (int j = 0; j < kWindowBytes[c]; ++j)
        for (int b = 0; b < 8; ++b)
          if (a.q[c][k][j][b] != other.q[c][k][j][b]) return false;
  return true;
}

static std::string hex16(uint16_t value) {
  char text[8];
  std::snprintf(text, sizeof text, "%04x", value);
  return text;
}

int main(int argc, char** argv) {
  std::string directory = argc > 1 ? argv[1] : "/tmp";
  H3Table table = random_table(1);

  // one wide vector
  {
    std::string path = directory + "/h3_whole.vh";
    std::ofstream out(path);
    out << "// test table\nlocalparam integer ANC_H3_ENTRIES = 3 * 3 * 16 * 8;\n";
    out << "localparam [16*ANC_H3_ENTRIES-1:0] ANC_H3_Q = {\n";
    for (int n = 3 * 3 * 16 * 8 - 1; n >= 0; --n) {
      int b = n % 8, j = (n / 8) % 16, k = (n / 128) % 3, c = n / 384;
      uint16_t q = j < kWindowBytes[c] ? table.q[c][k][j][b] : 0;
      out << "  16'h" << hex16(q) << (n ? ",\n" : "\n");
    }
    out << "};\n";
    out.close();
    REF_CHECK(same_table(read_h3_table(path), table));
  }

  // one vector per class and hash, written as one hex number
  {
    std::string path = directory + "/h3_rows.vh";
    std::ofstream out(path);
    for (int c = 0; c < kAnchorClasses; ++c)
      for (int k = 0; k < kBloomHashes; ++k) {
        out << "localparam [" << 16 * 8 * kWindowBytes[c] - 1 << ":0] MW_H3_C" << c << "_K" << k << " = "
            << 16 * 8 * kWindowBytes[c] << "'h";
        for (int n = kWindowBytes[c] * 8 - 1; n >= 0; --n)
          out << hex16(table.q[c][k][n / 8][n % 8]) << (n % 4 ? "" : "_");
        out << ";\n";
      }
    out.close();
    REF_CHECK(same_table(read_h3_table(path, "MW_H3"), table));
  }

  // one constant per entry, two per statement
  {
    std::string path = directory + "/h3_entries.vh";
    std::ofstream out(path);
    for (int c = 0; c < kAnchorClasses; ++c)
      for (int k = 0; k < kBloomHashes; ++k)
        for (int j = 0; j < kWindowBytes[c]; ++j)
          for (int b = 0; b < 8; b += 2)
            out << "localparam [15:0] Q_C" << c << "_K" << k << "_J" << j << "_B" << b << " = 16'h"
                << hex16(table.q[c][k][j][b]) << ", /* pair */ Q_C" << c << "_K" << k << "_J" << j << "_B" << b + 1
                << " = 16'd" << table.q[c][k][j][b + 1] << ";\n";
    out.close();
    REF_CHECK(same_table(read_h3_table(path, "Q"), table));
  }

  // number forms and a missing table
  {
    std::string path = directory + "/forms.vh";
    std::ofstream out(path);
    out << "localparam integer W = 8;\nlocalparam [W-1:0] A = 8'b1010_0101;\nlocalparam B = 'hFF, C = 12 * (3 + 1);\n"
        << "localparam [15:0] D = {4'hA, 4'h5, A};\nlocalparam [11:0] E = {3{4'h3}};\nlocalparam [3:0] F = 8'h3C;\n";
    out.close();
    VhParams params = read_vh_localparams(path);
    REF_CHECK_EQ(params.at("A").to_u64(), 0xA5u);
    REF_CHECK_EQ(params.at("B").to_u64(), 0xFFu);
    REF_CHECK_EQ(params.at("C").to_u64(), 48u);
    REF_CHECK_EQ(params.at("D").to_u64(), 0xA5A5u);
    REF_CHECK_EQ(params.at("E").to_u64(), 0x333u);
    REF_CHECK_EQ(params.at("F").to_u64(), 0xCu);
    bool refused = false;
    try {
      read_h3_table(path);
    } catch (const std::runtime_error&) {
      refused = true;
    }
    REF_CHECK(refused);
  }

  // folding and linearity on bytes that folding leaves alone
  {
    std::vector<uint8_t> upper = {'A', 'b', 'C', 'Z', '0', '1', '@', '['};
    std::vector<uint8_t> lower = {'a', 'b', 'c', 'z', '0', '1', '@', '['};
    for (int k = 0; k < 3; ++k) {
      REF_CHECK_EQ(h3_index(table, 1, k, upper.data()), h3_index(table, 1, k, lower.data()));
      REF_CHECK(h3_index(table, 0, k, upper.data()) != h3_index(table, 0, k, upper.data() + 4) ||
                table.q[0][k][0][0] == 0);
    }
    std::vector<uint8_t> x = {0x80, 0x01, 0x90, 0x0F}, y = {0x0F, 0x90, 0x01, 0x80}, xy(4);
    for (int i = 0; i < 4; ++i) xy[i] = x[i] ^ y[i];
    REF_CHECK_EQ(h3_index(table, 0, 2, xy.data()), h3_index(table, 0, 2, x.data()) ^ h3_index(table, 0, 2, y.data()));
    std::vector<uint8_t> zero(16, 0);
    REF_CHECK_EQ(h3_index(table, 2, 0, zero.data()), 0u);
    std::vector<uint8_t> one(16, 0);
    one[5] = 0x04;
    REF_CHECK_EQ(h3_index(table, 2, 1, one.data()), table.q[2][1][5][2]);
  }

  // Bloom image, hit positions, window limits and the false-positive rate
  {
    std::mt19937_64 rng(2);
    std::vector<Anchor> anchors;
    for (int c = 0; c < kAnchorClasses; ++c)
      for (int n = 0; n < 5500; ++n) {
        Anchor anchor;
        anchor.anchor_class = c;
        for (int i = 0; i < kWindowBytes[c] + int(rng() % 3); ++i) anchor.bytes.push_back(uint8_t(rng()));
        anchors.push_back(anchor);
      }
    BloomImage image = build_bloom(table, anchors);

    std::vector<uint8_t> history = {'x', 'y'};
    std::vector<uint8_t> beat(32, '.');
    std::vector<uint8_t> anchor8(anchors[5500].bytes.begin(), anchors[5500].bytes.begin() + 8);
    for (int i = 0; i < 8; ++i) beat[20 + i] = anchor8[i];
    REF_CHECK(hit_vector(image, table, history, beat).test(32 * 1 + 27));

    std::vector<uint8_t> anchor16(anchors[11000].bytes.begin(), anchors[11000].bytes.begin() + 16);
    std::vector<uint8_t> tail(anchor16.begin(), anchor16.begin() + 15);
    std::vector<uint8_t> next = {anchor16[15]};
    std::bitset<96> hits = hit_vector(image, table, tail, next);
    REF_CHECK(hits.test(64));
    std::vector<uint8_t> short_tail(anchor16.begin() + 1, anchor16.begin() + 15);
    REF_CHECK(!hit_vector(image, table, short_tail, next).test(64));
    std::vector<uint8_t> anchor4(anchors[0].bytes.begin(), anchors[0].bytes.begin() + 4);
    REF_CHECK(hit_vector(image, table, {}, anchor4).test(3));
    REF_CHECK_EQ(hit_vector(image, table, {}, std::vector<uint8_t>(anchor4.begin(), anchor4.begin() + 3)).count(), 0u);

    int missed = 0;
    for (const Anchor& anchor : anchors)
      if (!bloom_lookup(image, table, anchor.anchor_class, anchor.bytes.data())) ++missed;
    REF_CHECK_EQ(missed, 0);

    long windows = 0, false_hits = 0;
    std::vector<uint8_t> previous;
    for (int n = 0; n < 3000; ++n) {
      std::vector<uint8_t> random_beat(32);
      for (uint8_t& byte : random_beat) byte = uint8_t(rng());
      false_hits += long(hit_vector(image, table, previous, random_beat).count());
      windows += 96;
      previous = random_beat;
    }
    double rate = double(false_hits) / double(windows);
    std::printf("5,500 anchors per class: %ld hits in %ld random windows (%.2e per lookup)\n", false_hits, windows,
                rate);
    REF_CHECK(rate < 2e-3);

    int set_bits = 0;
    for (int w = 0; w < 128; ++w)
      for (uint32_t word : bloom_table_word(image, 2, 1, w)) set_bits += int(std::bitset<32>(word).count());
    int expected_bits = 0;
    for (bool bit : image.part[2][1]) expected_bits += bit ? 1 : 0;
    REF_CHECK_EQ(set_bits, expected_bits);
    uint16_t index = h3_index(table, 0, 0, anchor4.data());
    REF_CHECK((bloom_table_word(image, 0, 0, index / 512)[(index % 512) / 32] >> (index % 32)) & 1u);
  }

  return ref_result("test-ref bloom");
}
