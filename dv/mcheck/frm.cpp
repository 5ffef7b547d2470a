// tg_frm against its model
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>

#include "Vtg_frm.h"
#include "mcheck.h"
#include "stimulus.h"
#include "tg_model_frm.h"

using namespace mcheck;

namespace {

struct Scenario {
  std::string name;
  SymbolChannel channel;
  tgm::FrmConfig config;
  int vectors = 0;
  int bubble_gap = 0;
  int suspect_rate = 0;   // one vector in N suspect, 0 for none
  int slips = 0;          // random quarter-turn steps
  int wrong_known = 0;    // known symbols turned by a quarter, alone or two in a row
  long hunt_off_at = -1;  // drop seq_hunt_en for 20 vectors from here
  long garbage_at = -1;   // random symbols for 6 superframes from here
};

std::string sample_list(const tgm::Vector& v) {
  std::string text;
  for (const auto& s : v) text += hex_sample(s);
  return text;
}

void run(Bench<Vtg_frm>& bench, const Args& args, const Scenario& sc, uint64_t seed, Score& score) {
  Vtg_frm& dut = bench.dut();
  const int nsym = args.ns / 2;
  std::mt19937_64 rng(seed);

  dut.in_valid = 0;
  dut.in_suspect = 0;
  dut.cfg_mode = 0;
  dut.cfg_hunt_thresh = sc.config.hunt_thresh;
  dut.cfg_lock_hits = sc.config.lock_hits;
  dut.cfg_loss_misses = sc.config.loss_misses;
  dut.seq_hunt_en = 0;
  bench.reset();

  tgm::FrmModel model(args.ns, sc.config);
  SymbolSource source(args.ns, tgm::Mode::qpsk, seed, sc.channel);
  ValidPattern valid(seed + 7, sc.bubble_gap);

  Reporter blocks, status, idle;
  long blocks_compared = 0, status_compared = 0, idle_compared = 0;
  long model_blocks = 0, lock_steps = 0, model_slips = 0;
  int first_lanes[2] = {-1, -1};
  const int quiet = 12;
  bool hunt = false;
  int last_lock = 0;
  int wrong_left = 0;
  int wrong_pol = 0;

  for (long t = 0; t < quiet + sc.vectors; ++t) {
    // Bubbles hold every input
    while (!valid.next()) {
      dut.in_valid = 0;
      dut.in_x_data[0] ^= static_cast<uint32_t>(rng());
      bench.tick();
      ++idle_compared;
      if (dut.out_valid || dut.slip || dut.frm_lock != last_lock)
        idle.mismatch("bubble after step %ld: out_valid %d slip %d frm_lock %d (held %d)", t - 1, dut.out_valid,
                      dut.slip, dut.frm_lock, last_lock);
    }

    tgm::PolVector v;
    long s = t - quiet;
    if (s < 0) {
      v = quiet_vector(nsym);
    } else {
      source.channel().garbage = sc.garbage_at >= 0 && s >= sc.garbage_at && s < sc.garbage_at + 6 * 64;
      if (sc.slips && (rng() % (sc.vectors / sc.slips + 1)) == 0)
        source.slip(static_cast<int>(rng() & 1), static_cast<int>(rng() % nsym), (rng() & 1) ? 1 : 3);

      // A turn of the block start's symbol alone, undone on the next lane
      if (sc.wrong_known && wrong_left == 0 && (rng() % (sc.vectors / sc.wrong_known + 1)) == 0) {
        wrong_pol = static_cast<int>(rng() & 1);
        wrong_left = (rng() & 1) ? 2 : 1;
      }
      if (wrong_left > 0) {
        source.slip(wrong_pol, sc.channel.lane_offset, 1);
        source.slip(wrong_pol, sc.channel.lane_offset + 1, 3);
        --wrong_left;
      }
      v = source.next();
    }
    if (t >= 8) hunt = true;
    if (sc.hunt_off_at >= 0 && s >= sc.hunt_off_at && s < sc.hunt_off_at + 20) hunt = false;

    tgm::FrmInput in;
    in.x = v.x;
    in.y = v.y;
    in.suspect = sc.suspect_rate > 0 && (rng() % sc.suspect_rate) == 0;
    in.hunt_enable = hunt;

    put_vector(dut.in_x_data, in.x);
    put_vector(dut.in_y_data, in.y);
    dut.in_suspect = in.suspect;
    dut.seq_hunt_en = hunt;
    dut.in_valid = 1;
    bench.tick();
    tgm::FrmOutput exp = model.step(in);

    // Block output
    if (exp.valid || dut.out_valid) {
      ++blocks_compared;
      if (exp.valid) ++model_blocks;
      if (exp.slip) ++model_slips;
      if (exp.valid != static_cast<bool>(dut.out_valid)) {
        blocks.mismatch("step %ld: out_valid model %d rtl %d (model block %d)", t, exp.valid, dut.out_valid, exp.block);
      } else {
        tgm::Vector x = get_vector(dut.out_x_data, nsym);
        tgm::Vector y = get_vector(dut.out_y_data, nsym);
        tgm::Bits xr = from_port(dut.out_x_ref, 2 * nsym);
        tgm::Bits yr = from_port(dut.out_y_ref, 2 * nsym);
        bool refs = true;
        for (int i = 0; i < nsym; ++i)
          refs &= static_cast<int>(xr.get(2 * i, 2)) == exp.x_ref[i] && static_cast<int>(yr.get(2 * i, 2)) == exp.y_ref[i];
        if (x != exp.x || y != exp.y)
          blocks.mismatch("step %ld block %d: data model X %s Y %s, rtl X %s Y %s", t, exp.block, sample_list(exp.x).c_str(),
                          sample_list(exp.y).c_str(), sample_list(x).c_str(), sample_list(y).c_str());
        else if (!refs)
          blocks.mismatch("step %ld block %d: reference bits differ", t, exp.block);
        else if (exp.header != static_cast<bool>(dut.out_header) || exp.last != static_cast<bool>(dut.out_last) ||
                 exp.suspect != static_cast<bool>(dut.out_suspect) || exp.slip != static_cast<bool>(dut.slip))
          blocks.mismatch("step %ld block %d: flags header/last/suspect/slip model %d%d%d%d rtl %d%d%d%d", t, exp.block,
                          exp.header, exp.last, exp.suspect, exp.slip, dut.out_header, dut.out_last, dut.out_suspect,
                          dut.slip);
      }
    } else if (dut.slip) {
      ++blocks_compared;
      blocks.mismatch("step %ld: slip without a block", t);
    }

    // Lock state
    ++status_compared;
    if (exp.lock) ++lock_steps;
    if (exp.lock && first_lanes[0] < 0) {
      first_lanes[0] = exp.pilot_lane_x;
      first_lanes[1] = exp.pilot_lane_y;
    }
    bool lanes_ok = !exp.lock || (static_cast<int>(dut.pilot_lane_x) == exp.pilot_lane_x &&
                                  static_cast<int>(dut.pilot_lane_y) == exp.pilot_lane_y);
    if (exp.lock != static_cast<bool>(dut.frm_lock) || exp.lock != static_cast<bool>(dut.pilot_valid) ||
        exp.hypothesis != static_cast<int>(dut.frm_hypothesis) || !lanes_ok)
      status.mismatch("step %ld: lock/pilot_valid/hypothesis/lanes model %d %d %d %d,%d rtl %d %d %d %d,%d", t, exp.lock,
                      exp.lock, exp.hypothesis, exp.pilot_lane_x, exp.pilot_lane_y, dut.frm_lock, dut.pilot_valid,
                      dut.frm_hypothesis, dut.pilot_lane_x, dut.pilot_lane_y);
    last_lock = dut.frm_lock;
  }

  char note[96];
  std::snprintf(note, sizeof(note), "(%ld blocks, %ld locked steps, %ld slips in the model)", model_blocks, lock_steps,
                model_slips);
  score.group(sc.name + " blocks", model_blocks > 0 ? blocks_compared : 0, blocks.count(), note);
  char lanes[64];
  std::snprintf(lanes, sizeof(lanes), "(first lock at lanes %d,%d)", first_lanes[0], first_lanes[1]);
  score.group(sc.name + " lock", status_compared, status.count(), lanes);
  if (sc.bubble_gap > 0) score.group(sc.name + " bubbles", idle_compared, idle.count());
}

}  // namespace

int main(int argc, char** argv) {
  Args args = parse_args(argc, argv);
  Bench<Vtg_frm> bench(argc, argv);
  Score score("tg_frm");
  std::mt19937_64 rng(args.seed);
  const int nsym = args.ns / 2;
  const int superframes = args.vectors > 0 ? static_cast<int>(args.vectors / 64) : 10;

  tgm::FrmConfig strict;
  strict.hunt_thresh = nsym;
  strict.lock_hits = 3;
  strict.loss_misses = 3;

  auto make = [&](const std::string& name) {
    Scenario sc;
    sc.name = name;
    sc.config = strict;
    sc.vectors = superframes * 64;
    sc.channel.lane_offset = static_cast<int>(rng() % nsym);
    sc.channel.quadrant[0] = static_cast<int>(rng() & 3);
    sc.channel.quadrant[1] = static_cast<int>(rng() & 3);
    return sc;
  };

  Scenario straight = make("straight");
  run(bench, args, straight, args.seed * 101 + 1, score);

  Scenario swapped = make("swap_conj");
  swapped.channel.swap = true;
  swapped.channel.conjugate = true;
  swapped.bubble_gap = 5;
  run(bench, args, swapped, args.seed * 101 + 2, score);

  Scenario skew = make("y_late");
  skew.channel.delay_y = nsym - skew.channel.lane_offset + static_cast<int>(rng() % nsym);
  skew.bubble_gap = 3;
  skew.suspect_rate = 9;
  run(bench, args, skew, args.seed * 101 + 3, score);

  Scenario x_late = make("x_late");
  x_late.channel.lane_offset = nsym - 1;
  x_late.channel.delay_y = 0;
  x_late.channel.swap = true;
  run(bench, args, x_late, args.seed * 101 + 4, score);

  // Header symbol 0 repeated just before the header gives a hit one symbol early
  Scenario echo = make("echo_header");
  echo.channel.echo_header = true;
  echo.channel.lane_offset = 2 % nsym;
  run(bench, args, echo, args.seed * 101 + 8, score);

  Scenario echo_wrap = make("echo_header_wrap");
  echo_wrap.channel.echo_header = true;
  echo_wrap.channel.lane_offset = 0;
  run(bench, args, echo_wrap, args.seed * 101 + 9, score);

  Scenario slips = make("slips");
  slips.slips = 12;
  slips.bubble_gap = 4;
  run(bench, args, slips, args.seed * 101 + 5, score);

  Scenario noisy = make("noise");
  noisy.channel.noise = 560;
  noisy.config.hunt_thresh = nsym > 8 ? nsym - 6 : nsym - 1;
  noisy.config.lock_hits = 2;
  noisy.config.loss_misses = 2;
  run(bench, args, noisy, args.seed * 101 + 6, score);

  Scenario relock = make("loss_relock");
  relock.garbage_at = 3 * 64;
  relock.hunt_off_at = 14 * 64 + 5;
  relock.vectors = 18 * 64;
  relock.bubble_gap = 6;
  run(bench, args, relock, args.seed * 101 + 7, score);

  Scenario wrong = make("wrong_known");
  wrong.wrong_known = 24;
  // One known symbol in about 18 is turned, and the hunt needs three of them right per header
  wrong.config.lock_hits = 2;
  wrong.channel.lane_offset = static_cast<int>(rng() % (nsym - 1));
  wrong.bubble_gap = 5;
  run(bench, args, wrong, args.seed * 101 + 10, score);

  // One mismatch allowed, so the symbol before the header also hits in the same vector
  for (int lane = 1; lane < nsym; ++lane) {
    Scenario loose = make("loose_lane_" + std::to_string(lane));
    loose.config.hunt_thresh = nsym - nsym / std::min(nsym, tgm::kHuntLength);
    loose.channel.lane_offset = lane;
    run(bench, args, loose, args.seed * 101 + 10 + lane, score);
  }

  // The neighbor after a header in the last lane falls in the next slot. It takes the lock only
  // after a tie restarts the header's own entry, so this case runs on several streams.
  for (int run_index = 1; run_index <= 4; ++run_index) {
    Scenario last = make("loose_last_" + std::to_string(run_index));
    last.config.hunt_thresh = nsym - nsym / std::min(nsym, tgm::kHuntLength);
    last.channel.lane_offset = nsym - 1;
    run(bench, args, last, args.seed * 101 + 40 + run_index, score);
  }

  return score.finish();
}
