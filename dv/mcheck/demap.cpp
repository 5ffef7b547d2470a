// tg_demap against its model
#include <algorithm>
#include <cstdio>
#include <vector>
#include <random>
#include <string>

#include "Vtg_demap.h"
#include "mcheck.h"
#include "tg_model_demap.h"
#include "tg_model_framing.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  tgm::DemapConfig config;
  long cycles = 6000;
  int bubble_gap = 0;
  int suspect_rate = 0;
  int noise = 60;
  bool backpressure = false;     // bursts of at most 8 low cycles
  long stall_at = -1;            // tready low for 64 cycles from here
  bool lock_episodes = false;
  bool enable_toggles = false;
  long soft_reset_at = -1;
  int stall_cycles = 64;
};

class BlockSource {
 public:
  BlockSource(int ns, tgm::Mode mode, int noise, uint64_t seed)
      : nsym_(ns / 2), mode_(mode), noise_(noise), rng_(seed), framer_(ns, mode, seed) {}

  tgm::DemapBlock next(bool suspect) {
    std::vector<tgm::TxSymbol> tx[2];
    framer_.next_block(tx[0], tx[1]);
    tgm::DemapBlock b;
    b.header = tx[0][0].header;
    b.last = tx[0][0].block == tgm::kBlocks - 1;
    b.suspect = suspect;
    for (int p = 0; p < 2; ++p) {
      tgm::Vector& v = p ? b.y : b.x;
      std::vector<int>& ref = p ? b.y_ref : b.x_ref;
      ref.assign(nsym_, 0);
      for (int i = 0; i < nsym_; ++i) {
        tgm::Sample s = tx[p][i].value;
        int span = 2 * noise_ + 1;
        s = tgm::saturate_sample(s.i + static_cast<int>(rng_() % span) - noise_,
                                 s.q + static_cast<int>(rng_() % span) - noise_);
        if (rng_() % 97 == 0) s.i = static_cast<int>(rng_() % 4096) - 2048;
        if (rng_() % 97 == 0) s.q = (rng_() & 1) ? 2047 : -2048;
        v.push_back(s);
        if (tx[p][i].header || tx[p][i].pilot) ref[i] = (tx[p][i].bits[1] << 1) | tx[p][i].bits[0];
      }
    }
    return b;
  }

 private:
  int nsym_;
  tgm::Mode mode_;
  int noise_;
  std::mt19937_64 rng_;
  tgm::Framer framer_;
};

void run(Bench<Vtg_demap>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_demap& dut = bench.dut();
  const int nsym = args.ns / 2;
  std::mt19937_64 rng(seed);

  dut.soft_rst = 0;
  dut.in_valid = 0;
  dut.in_suspect = 0;
  dut.in_header = 0;
  dut.in_last = 0;
  dut.cfg_mode = sc.config.mode == tgm::Mode::qam16;
  dut.cfg_llr_scale = sc.config.llr_scale;
  dut.cfg_mon_win_log2 = sc.config.mon_win_log2;
  dut.lock_down = 0;
  dut.out_enable = 1;
  dut.m_axis_tready = 1;
  bench.reset();

  tgm::DemapModel model(args.ns, sc.config);
  BlockSource source(args.ns, sc.config.mode, sc.noise, seed ^ 0x77);
  ValidPattern valid(seed + 3, sc.bubble_gap);

  Reporter port, errors, monitor, monitor_timing, drop_timing;
  struct Pulse {
    long cycle;
    tgm::DemapMonitor value;
  };
  std::vector<Pulse> model_pulses, rtl_pulses;
  long port_compared = 0, beats = 0, errors_compared = 0, rtl_drops = 0;
  int ready_low = 0, lock_left = 0, hush = 0;
  bool enable = true;

  for (long c = 0; c < sc.cycles; ++c) {
    tgm::DemapCycleInput in;

    // Block input
    // A change of out_enable is kept 8 cycles clear of blocks on both sides
    if (sc.enable_toggles && hush == 0 && rng() % 150 == 0) hush = 16;
    bool held = hush > 0;
    if (hush > 0 && --hush == 8) enable = !enable;
    in.valid = !held && valid.next();
    if (in.valid) in.block = source.next(sc.suspect_rate && rng() % sc.suspect_rate == 0);

    // Sequencer and FEC side
    in.out_enable = enable;
    if (sc.lock_episodes) {
      if (lock_left > 0) --lock_left;
      else if (rng() % 700 == 0) lock_left = 1 + static_cast<int>(rng() % 30);
    }
    in.lock_down = lock_left > 0;
    if (ready_low > 0) --ready_low;
    else if (sc.backpressure && rng() % 512 == 0) ready_low = 1 + static_cast<int>(rng() % 8);
    if (sc.stall_at >= 0 && c == sc.stall_at) ready_low = sc.stall_cycles;
    in.tready = ready_low == 0;
    in.soft_rst = sc.soft_reset_at >= 0 && c >= sc.soft_reset_at && c < sc.soft_reset_at + 4;

    dut.in_valid = in.valid;
    if (in.valid) {
      put_vector(dut.in_x_data, in.block.x);
      put_vector(dut.in_y_data, in.block.y);
      tgm::Bits xr(2 * nsym), yr(2 * nsym);
      for (int i = 0; i < nsym; ++i) {
        xr.set(2 * i, 2, in.block.x_ref[i]);
        yr.set(2 * i, 2, in.block.y_ref[i]);
      }
      to_port(dut.in_x_ref, xr);
      to_port(dut.in_y_ref, yr);
      dut.in_suspect = in.block.suspect;
      dut.in_header = in.block.header;
      dut.in_last = in.block.last;
    }
    dut.out_enable = in.out_enable;
    dut.lock_down = in.lock_down;
    dut.m_axis_tready = in.tready;
    dut.soft_rst = in.soft_rst;
    bench.tick();
    tgm::DemapCycleOutput exp = model.cycle(in);

    // Port, every cycle
    ++port_compared;
    if (exp.tvalid != static_cast<bool>(dut.m_axis_tvalid)) {
      port.mismatch("cycle %ld: tvalid model %d rtl %d (model fifo %d)", c, exp.tvalid, dut.m_axis_tvalid,
                    model.fifo_level());
    } else if (exp.tvalid) {
      tgm::Bits data = from_port(dut.m_axis_tdata, (nsym - 1) * 32);
      tgm::Bits keep = from_port(dut.m_axis_tkeep, (nsym - 1) * 4);
      if (data != exp.beat.tdata || keep != exp.beat.tkeep || exp.beat.tlast != static_cast<bool>(dut.m_axis_tlast) ||
          exp.tuser != static_cast<bool>(dut.m_axis_tuser))
        port.mismatch("cycle %ld: beat model tdata %08x tkeep %03x tlast %d tuser %d, rtl %08x %03x %d %d", c,
                      exp.beat.tdata.word(0), exp.beat.tkeep.word(0), exp.beat.tlast, exp.tuser, data.word(0),
                      keep.word(0), dut.m_axis_tlast, dut.m_axis_tuser);
      if (in.tready) ++beats;
    }

    if (args.verbose > 2 && in.tready && (exp.tvalid || dut.m_axis_tvalid))
      std::printf("  cycle %ld accept model %d %08x %d%d rtl %d %08x %d%d\n", c, exp.tvalid, exp.beat.tdata.word(0),
                  exp.beat.tlast, exp.tuser, dut.m_axis_tvalid, from_port(dut.m_axis_tdata, 32).word(0),
                  dut.m_axis_tlast, dut.m_axis_tuser);

    // Bit errors
    ++errors_compared;
    if (exp.pilot_bit_errors != dut.pilot_bit_errors || exp.header_bit_errors != dut.header_bit_errors)
      errors.mismatch("cycle %ld: pilot/header errors model %d %d rtl %d %d", c, exp.pilot_bit_errors,
                      exp.header_bit_errors, dut.pilot_bit_errors, dut.header_bit_errors);
    rtl_drops += dut.drop;
    if (exp.drop != static_cast<bool>(dut.drop)) drop_timing.mismatch("cycle %ld: drop model %d rtl %d", c, exp.drop, dut.drop);
    if (args.verbose > 1 && (exp.drop || dut.drop || (exp.tvalid && exp.beat.tlast) || (dut.m_axis_tvalid && dut.m_axis_tlast)))
      std::printf("  cycle %ld: drop model %d rtl %d, tlast model %d rtl %d tready %d fifo %d\n", c, exp.drop, dut.drop,
                  exp.tvalid && exp.beat.tlast, dut.m_axis_tvalid && dut.m_axis_tlast, in.tready, model.fifo_level());

    // Monitor pulses, compared in order after the run
    if (exp.mon_valid) model_pulses.push_back({c, exp.monitor});
    if (dut.mon_valid)
      rtl_pulses.push_back({c, tgm::DemapMonitor{static_cast<int16_t>(dut.mon_snr_db), static_cast<int16_t>(dut.mon_q_db),
                                                 static_cast<int16_t>(dut.mon_evm)}});
  }

  size_t pulses = std::max(model_pulses.size(), rtl_pulses.size());
  for (size_t k = 0; k < pulses; ++k) {
    if (k >= model_pulses.size() || k >= rtl_pulses.size()) {
      monitor.mismatch("window %zu: pulses model %zu rtl %zu", k, model_pulses.size(), rtl_pulses.size());
      break;
    }
    const Pulse& m = model_pulses[k];
    const Pulse& r = rtl_pulses[k];
    if (m.value.snr_db != r.value.snr_db || m.value.q_db != r.value.q_db || m.value.evm != r.value.evm)
      monitor.mismatch("window %zu: snr/q/evm model %d %d %d rtl %d %d %d", k, m.value.snr_db, m.value.q_db,
                       m.value.evm, r.value.snr_db, r.value.q_db, r.value.evm);
    if (m.cycle != r.cycle)
      monitor_timing.mismatch("window %zu: mon_valid in cycle %ld after the model's %ld", k, r.cycle, m.cycle);
  }

  char note[96];
  std::snprintf(note, sizeof(note), "(%ld beats, %ld closes, %ld drops in the model, %ld from the design)", beats,
                model.closes(), model.drops(), rtl_drops);
  score.group(sc.name + " port", beats > 0 ? port_compared : 0, port.count(), note);
  score.group(sc.name + " drops", port_compared, drop_timing.count());
  score.group(sc.name + " bit errors", errors_compared, errors.count());
  score.group(sc.name + " monitor values", static_cast<long>(pulses), monitor.count());
  score.group(sc.name + " monitor timing", static_cast<long>(pulses), monitor_timing.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_demap> bench(argc, argv);
  Score score("tg_demap");
  std::mt19937_64 rng(args.seed);
  const long cycles = args.vectors > 0 ? args.vectors : 6000;

  Scenario qpsk;
  qpsk.name = "qpsk";
  qpsk.config.mode = tgm::Mode::qpsk;
  qpsk.config.llr_scale = 32;
  qpsk.config.mon_win_log2 = 3;
  qpsk.cycles = cycles;
  run(bench, args, qpsk, args.seed * 31 + 1, score);

  Scenario qam;
  qam.name = "qam16";
  qam.config.mode = tgm::Mode::qam16;
  qam.config.llr_scale = 16 + static_cast<int>(rng() % 200);
  qam.config.mon_win_log2 = 2;
  qam.noise = 90;
  qam.cycles = cycles;
  qam.bubble_gap = 6;
  qam.suspect_rate = 11;
  run(bench, args, qam, args.seed * 31 + 2, score);

  Scenario pressure;
  pressure.name = "backpressure";
  pressure.config.mode = tgm::Mode::qam16;
  pressure.config.llr_scale = 255;
  pressure.config.mon_win_log2 = 0;
  pressure.cycles = cycles;
  pressure.bubble_gap = 30;
  pressure.backpressure = true;
  pressure.lock_episodes = true;
  run(bench, args, pressure, args.seed * 31 + 3, score);

  Scenario enable;
  enable.name = "out_enable";
  enable.config.mode = tgm::Mode::qpsk;
  enable.config.llr_scale = 100;
  enable.config.mon_win_log2 = 5;
  enable.cycles = cycles;
  enable.bubble_gap = 3;
  enable.enable_toggles = true;
  run(bench, args, enable, args.seed * 31 + 4, score);

  Scenario overflow;
  overflow.name = "overflow";
  overflow.config.mode = tgm::Mode::qpsk;
  overflow.config.llr_scale = 40;
  overflow.cycles = cycles;
  overflow.stall_at = 700;
  overflow.stall_cycles = 90;
  overflow.lock_episodes = true;
  run(bench, args, overflow, args.seed * 31 + 5, score);

  // Soft reset while a beat is held on the port
  for (int k = 0; k < 2; ++k) {
    Scenario soft;
    soft.name = k ? "soft_reset_idle" : "soft_reset_held";
    soft.config.mode = tgm::Mode::qam16;
    soft.config.llr_scale = 64;
    soft.cycles = cycles;
    soft.bubble_gap = 9;
    soft.soft_reset_at = 1000 + static_cast<long>(rng() % 64);
    soft.stall_at = k ? -1 : soft.soft_reset_at - 2;
    soft.stall_cycles = 9;
    run(bench, args, soft, args.seed * 31 + 6 + k, score);
  }

  // Components spread across the ring threshold 2a and the kink of g(), at a random scale
  Scenario levels;
  levels.name = "qam16_levels";
  levels.config.mode = tgm::Mode::qam16;
  levels.config.llr_scale = 16 + static_cast<int>(rng() % 240);
  levels.config.mon_win_log2 = 2;
  levels.noise = 240;
  levels.cycles = cycles;
  levels.bubble_gap = 5;
  run(bench, args, levels, args.seed * 31 + 8, score);

  return score.finish();
}
