// Polarization unit testbench
#include <verilated.h>
#include "Vdpl_pol.h"
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>
#include <algorithm>

struct Vec { int64_t s0, s1, s2, floor, pad, dolp, aolp, clamp, below; };
struct Lane { Vec v; int sat; };
struct Beat { int cycle; int sof, eol, eof, mask; Lane lane[4]; };

static const int LAT = 23;
static const int W = 19;

static uint32_t mask19(int64_t v) { return (uint32_t)(v & ((1 << W) - 1)); }
static int64_t sext19(uint64_t v) { v &= (1u << W) - 1; return (v & (1u << (W - 1))) ? (int64_t)v - (1 << W) : (int64_t)v; }

static void put(VlWide<3>& w, int lane, uint32_t v) {
  for (int b = 0; b < W; b++) {
    int bit = lane * W + b;
    uint32_t& word = w[bit / 32];
    if ((v >> b) & 1) word |= 1u << (bit % 32); else word &= ~(1u << (bit % 32));
  }
}
static uint32_t get(const VlWide<3>& w, int lane) {
  uint32_t v = 0;
  for (int b = 0; b < W; b++) { int bit = lane * W + b; v |= ((w[bit / 32] >> (bit % 32)) & 1u) << b; }
  return v;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 3) { fprintf(stderr, "usage: tb_pol VECTORS SEED\n"); return 2; }
  FILE* f = fopen(argv[1], "r");
  if (!f) { fprintf(stderr, "tb_pol: cannot open %s\n", argv[1]); return 2; }
  std::mt19937 rng(atoi(argv[2]));
  std::vector<Vec> all;
  Vec v;
  while (fscanf(f, "%ld %ld %ld %ld %ld %ld %ld %ld %ld", &v.s0, &v.s1, &v.s2, &v.floor, &v.pad,
                &v.dolp, &v.aolp, &v.clamp, &v.below) == 9)
    all.push_back(v);
  fclose(f);
  if (all.empty()) { fprintf(stderr, "tb_pol: no vectors\n"); return 2; }
  printf("tb_pol: %zu vectors\n", all.size());

  // Group by floor so the four lanes of a beat share one floor value
  std::map<int64_t, std::vector<Vec>> groups;
  for (auto& x : all) groups[x.floor].push_back(x);
  std::vector<std::vector<Vec>> beats;
  for (auto& g : groups) {
    auto& list = g.second;
    for (size_t i = 0; i < list.size(); i += 4) {
      std::vector<Vec> b;
      for (int l = 0; l < 4; l++) b.push_back(list[(i + l) % list.size()]);
      beats.push_back(b);
    }
  }
  std::shuffle(beats.begin(), beats.end(), rng);

  Vdpl_pol* dut = new Vdpl_pol;
  std::deque<Beat> pending;
  long errors = 0, checked = 0, bounded = 0, resets = 0;
  double worst_dolp = 0, worst_aolp = 0;
  int cycle = 0;
  size_t next = 0;
  int reset_left = 4;
  int since_reset = 0;
  std::uniform_real_distribution<double> u(0, 1);

  auto tick = [&]() {
    dut->aclk = 0; dut->eval();
    dut->aclk = 1; dut->eval();
    cycle++;
  };

  while (next < beats.size() || !pending.empty()) {
    // Drive inputs for this cycle
    bool in_reset = reset_left > 0;
    dut->aresetn = in_reset ? 0 : 1;
    bool drive = !in_reset && next < beats.size() && u(rng) < 0.75;
    dut->s_valid = drive;
    Beat b{};
    b.cycle = cycle;
    b.sof = rng() & 1; b.eol = rng() & 1; b.eof = rng() & 1; b.mask = rng() & 15;
    dut->s_sof = b.sof; dut->s_eol = b.eol; dut->s_eof = b.eof; dut->s_mask = b.mask;
    int sat = rng() & 15, pad = 0;
    if (drive) {
      auto& bv = beats[next++];
      for (int l = 0; l < 4; l++) { b.lane[l].v = bv[l]; b.lane[l].sat = (sat >> l) & 1; pad |= (int)bv[l].pad << l; }
      dut->act_pol_floor = (uint32_t)bv[0].floor;
    } else {
      dut->act_pol_floor = rng() & 0x3FFFF;
      for (int l = 0; l < 4; l++) { b.lane[l].v = Vec{(int64_t)(rng() % 524288) - 262144, (int64_t)(rng() % 524288) - 262144, (int64_t)(rng() % 524288) - 262144, 0, 0, 0, 0, 0, 0}; pad |= (rng() & 1) << l; }
    }
    for (int l = 0; l < 4; l++) {
      put(dut->s_s0, l, mask19(b.lane[l].v.s0));
      put(dut->s_s1, l, mask19(b.lane[l].v.s1));
      put(dut->s_s2, l, mask19(b.lane[l].v.s2));
    }
    dut->s_sat = sat; dut->s_pad = pad;
    if (drive) pending.push_back(b);

    // Check outputs of this cycle against the beat LAT cycles earlier
    dut->aclk = 0; dut->eval();
    bool expect = !pending.empty() && pending.front().cycle == cycle - LAT && since_reset >= LAT;
    if (!in_reset && dut->m_valid != (expect ? 1 : 0)) {
      if (errors++ < 10) printf("tb_pol: cycle %d m_valid %d expected %d\n", cycle, dut->m_valid, expect);
    }
    if (!in_reset && expect && dut->m_valid) {
      Beat e = pending.front(); pending.pop_front();
      if (dut->m_sof != e.sof || dut->m_eol != e.eol || dut->m_eof != e.eof || dut->m_mask != e.mask)
        if (errors++ < 10) printf("tb_pol: cycle %d frame flags differ\n", cycle);
      for (int l = 0; l < 4; l++) {
        const Vec& x = e.lane[l].v;
        uint32_t dolp = (dut->m_dolp >> (16 * l)) & 0xFFFF;
        uint32_t aolp = (dut->m_aolp >> (16 * l)) & 0xFFFF;
        int clamp = (dut->m_clamp >> l) & 1, below = (dut->m_floor >> l) & 1;
        int osat = (dut->m_sat >> l) & 1, opad = (dut->m_pad >> l) & 1;
        int64_t s0 = sext19(get(dut->m_s0, l)), s1 = sext19(get(dut->m_s1, l)), s2 = sext19(get(dut->m_s2, l));
        bool ok = dolp == (uint32_t)x.dolp && aolp == (uint32_t)x.aolp && clamp == x.clamp &&
                  below == x.below && osat == e.lane[l].sat && opad == x.pad &&
                  s0 == (x.pad ? 0 : x.s0) && s1 == (x.pad ? 0 : x.s1) && s2 == (x.pad ? 0 : x.s2);
        checked++;
        if (!ok && errors++ < 10)
          printf("tb_pol: s=(%ld,%ld,%ld) floor %ld pad %ld: dolp %u/%ld aolp %u/%ld clamp %d/%ld floor %d/%ld\n",
                 x.s0, x.s1, x.s2, x.floor, x.pad, dolp, x.dolp, aolp, x.aolp, clamp, x.clamp, below, x.below);
        // Accuracy against double precision, inside the specification's bounds
        double mag = std::hypot((double)x.s1, (double)x.s2);
        if (!x.pad && x.s0 > x.floor && mag >= 16.0) {
          bounded++;
          double ref = std::min(mag / (double)x.s0 * 65536.0, 65535.0);
          double de = std::fabs((double)dolp - ref);
          double th = std::atan2((double)x.s2, (double)x.s1) * 180.0 / M_PI;
          double ao = th < 0 ? th / 2 + 180.0 : th / 2;
          double d = std::fabs(aolp * 180.0 / 65536.0 - ao);
          d = std::min(d, 180.0 - d);
          worst_dolp = std::max(worst_dolp, de);
          worst_aolp = std::max(worst_aolp, d);
          if ((de > 32.0 || d > 0.05) && errors++ < 10)
            printf("tb_pol: accuracy s=(%ld,%ld,%ld): dolp err %.2f codes aolp err %.4f deg\n", x.s0, x.s1, x.s2, de, d);
        }
      }
    }
    if (!in_reset && !expect && !pending.empty() && pending.front().cycle < cycle - LAT) {
      if (errors++ < 10) printf("tb_pol: beat of cycle %d lost\n", pending.front().cycle);
      pending.pop_front();
    }
    dut->aclk = 1; dut->eval();
    cycle++;
    since_reset = in_reset ? 0 : since_reset + 1;
    if (reset_left > 0) reset_left--;

    // Reset in mid-traffic a few times; beats in flight are dropped
    if (!in_reset && u(rng) < 0.00005 && resets < 3) {
      resets++;
      reset_left = 1 + (rng() % 3);
      printf("tb_pol: reset at cycle %d with %zu beats in flight\n", cycle, pending.size());
      pending.clear();
    }
  }
  printf("tb_pol: %d cycles, %ld lanes checked bit-exact, %ld in the accuracy bounds, %ld resets\n",
         cycle, checked, bounded, resets);
  printf("tb_pol: worst DoLP16 error %.2f codes, worst AoLP16 error %.5f deg\n", worst_dolp, worst_aolp);
  delete dut;
  if (checked == 0 || bounded == 0) { printf("tb_pol: nothing checked\n"); return 1; }
  printf("%ld passed, %ld failed\n", errors ? 0 : 1L, errors ? 1L : 0);
  return errors ? 1 : 0;
}
