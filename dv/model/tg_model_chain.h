// Receive chain composed from the unit models
#pragma once

#include <memory>
#include <vector>

#include "tg_model.h"
#include "tg_model_cdc.h"
#include "tg_model_cpr.h"
#include "tg_model_demap.h"
#include "tg_model_foe.h"
#include "tg_model_frm.h"
#include "tg_model_ingress.h"
#include "tg_model_mimo.h"
#include "tg_model_tr.h"

namespace tgm {

struct FrontCycleInput {
  bool reset = false;      // datapath reset: every unit, tg_cdc's banks kept
  bool csr_reset = false;  // hard reset, which also clears tg_cdc's bank selection
  bool adc_valid = false;
  AdcVector adc;
  int32_t coarse_word = 0;  // tg_foe's W during this cycle
  IngressConfig ingress;
  CdcCycleInput cdc;  // controls and coefficient port; the vector comes from tg_ingress
  TrCycleInput tr;    // controls and configuration; the vector comes from tg_cdc
};

struct FrontCycleOutput {
  IngressCycleOutput ingress;
  PreRotatorOutput prerotator;
  CdcCycleOutput cdc;
  TrCycleOutput tr;
};

// tg_ingress, the pre-rotator, tg_cdc and tg_tr, one clock cycle at a time. Every unit takes the outputs that the
// unit before it showed after the previous edge, as the registered ports do in the design.
class FrontModel {
 public:
  explicit FrontModel(int ns) : ns_(ns), ingress_(ns), prerotator_(ns), cdc_(ns), tr_(ns) {}

  FrontCycleOutput cycle(const FrontCycleInput& in) {
    FrontCycleOutput out;
    if (in.reset) {
      ingress_ = IngressCycleModel(ns_);
      prerotator_ = PreRotatorModel(ns_);
      tr_ = TrModel(ns_);
      CdcCycleInput c = in.cdc;
      c.reset = true;
      c.csr_reset = in.csr_reset;
      c.valid = false;
      c.x.assign(ns_, Sample{});
      c.y.assign(ns_, Sample{});
      out.cdc = cdc_.cycle(c);
      out.cdc.valid = false;
      last_ = out;
      return out;
    }

    TrCycleInput t = in.tr;
    t.valid = last_.cdc.valid;
    t.suspect = last_.cdc.suspect;
    t.x = last_.cdc.x;
    t.y = last_.cdc.y;
    // tg_cdc's first vectors carry no defined data, and the model takes them as zeros
    t.x.resize(ns_);
    t.y.resize(ns_);
    out.tr = tr_.cycle(t);

    CdcCycleInput c = in.cdc;
    c.valid = last_.prerotator.valid;
    c.suspect = last_.prerotator.suspect;
    c.x = last_.prerotator.x;
    c.y = last_.prerotator.y;
    c.x.resize(ns_);
    c.y.resize(ns_);
    out.cdc = cdc_.cycle(c);

    PreRotatorInput p;
    p.valid = last_.ingress.valid;
    p.suspect = last_.ingress.vector.suspect;
    p.x = last_.ingress.vector.samples.x;
    p.y = last_.ingress.vector.samples.y;
    p.word = in.coarse_word;
    p.restart = in.tr.restart;
    out.prerotator = prerotator_.cycle(p);

    out.ingress = ingress_.cycle(in.adc_valid, in.adc, in.ingress);
    last_ = out;
    return out;
  }

 private:
  int ns_;
  IngressCycleModel ingress_;
  PreRotatorModel prerotator_;
  CdcModel cdc_;
  TrModel tr_;
  FrontCycleOutput last_;
};

struct ChainConfig {
  MimoConfig mimo;
  FoeConfig foe;
  CprConfig cpr;
  FrmConfig frm;
  DemapConfig demap;
};

struct ChainInput {
  PolVector samples;  // tg_tr's output, symbol and midpoint pairs
  bool suspect = false;
  bool taps_reset = false;
  bool hold = false;
  bool center_en = false;
  bool coarse_run = false;
  bool fine_en = false;
  bool freq_hold = false;
  bool cpr_restart = false;
  bool hunt_enable = true;
  bool restart = false;      // tr_restart, clears the coarse word
  bool front_valid = false;  // the pre-rotator's input valid in this cycle

  // Spectrum sums from tg_cdc, in the cycle they arrive
  bool spec_valid = false;
  uint32_t spec_pos = 0;
  uint32_t spec_neg = 0;
};

struct ChainOutput {
  bool block_valid = false;
  FrmOutput block;
  bool beat_valid = false;
  DemapBeat beat;
  bool mimo_lock = false;
  bool coarse_done = false;
  bool fine_lock = false;
  bool disagree = false;
  uint32_t foe_freq = 0;
  int32_t coarse_word = 0;
  bool cpr_lock = false;
};

// tg_mimo, tg_foe, tg_cpr, tg_frm and the packing of tg_demap, one valid vector at a time
class ChainModel {
 public:
  ChainModel(int ns, const ChainConfig& config)
      : ns_(ns),
        config_(config),
        mimo_(ns),
        foe_(ns),
        cpr_(ns, config.cpr),
        frm_(ns, config.frm),
        demap_(ns, config.demap) {}

  // A cycle without a vector still clocks the coarse frequency estimator
  ChainOutput idle(const ChainInput& in) {
    ChainOutput out;
    FoeCycleOutput rotated = foe_.cycle(foe_input(in, false));
    report_foe(rotated, out);
    return out;
  }

  ChainOutput step(const ChainInput& in) {
    ChainOutput out;

    MimoInput m;
    m.x = in.samples.x;
    m.y = in.samples.y;
    m.suspect = in.suspect;
    m.taps_reset = in.taps_reset;
    m.hold = in.hold;
    m.center_en = in.center_en;
    m.config = config_.mimo;
    MimoOutput equalized = mimo_.step(m);
    out.mimo_lock = equalized.lock;
    if (!equalized.defined) {
      report_foe(foe_.cycle(foe_input(in, false)), out);
      return out;
    }

    FoeCycleInput o = foe_input(in, true);
    o.x = equalized.x;
    o.y = equalized.y;
    o.suspect = equalized.suspect;
    FoeCycleOutput rotated = foe_.cycle(o);
    report_foe(rotated, out);
    if (!rotated.defined) return out;

    CprInput c;
    c.x = rotated.x;
    c.y = rotated.y;
    c.suspect = rotated.suspect;
    c.restart = in.cpr_restart;
    CprOutput recovered = cpr_.step(c);
    out.cpr_lock = recovered.lock;
    if (!recovered.defined) return out;

    FrmInput f;
    f.x = recovered.x;
    f.y = recovered.y;
    f.suspect = recovered.suspect;
    f.hunt_enable = in.hunt_enable;
    out.block = frm_.step(f);
    out.block_valid = out.block.valid;
    if (out.block_valid && !out.block.header) {
      DemapBlock b;
      b.suspect = out.block.suspect;
      b.header = out.block.header;
      b.last = out.block.last;
      b.x = out.block.x;
      b.y = out.block.y;
      b.x_ref = out.block.x_ref;
      b.y_ref = out.block.y_ref;
      out.beat = demap_.pack(b);
      out.beat_valid = true;
    }
    pilot_ = out.block.lock;
    pilot_lane_x_ = out.block.pilot_lane_x;
    pilot_lane_y_ = out.block.pilot_lane_y;
    return out;
  }

 private:
  int ns_;
  ChainConfig config_;
  MimoModel mimo_;
  FoeModel foe_;
  CprModel cpr_;
  FrmModel frm_;
  DemapModel demap_;
  // Frame lock and the pilot lanes reach tg_foe from the latest tg_frm step. In the design they
  // cross the pipelines of tg_cpr and tg_frm, so the first vector they act on can differ by a few.
  bool pilot_ = false;
  int pilot_lane_x_ = 0;
  int pilot_lane_y_ = 0;

  FoeCycleInput foe_input(const ChainInput& in, bool valid) const {
    FoeCycleInput o;
    o.valid = valid;
    o.spec_valid = in.spec_valid;
    o.spec_pos = in.spec_pos;
    o.spec_neg = in.spec_neg;
    o.pilot_valid = pilot_;
    o.pilot_lane_x = pilot_lane_x_;
    o.pilot_lane_y = pilot_lane_y_;
    o.coarse_run = in.coarse_run;
    o.fine_en = in.fine_en;
    o.freq_hold = in.freq_hold;
    o.restart = in.restart;
    o.front_valid = in.front_valid;
    o.config = config_.foe;
    return o;
  }

  static void report_foe(const FoeCycleOutput& rotated, ChainOutput& out) {
    out.coarse_done = rotated.coarse_done;
    out.fine_lock = rotated.fine_lock;
    out.disagree = rotated.disagree;
    out.foe_freq = rotated.foe_freq;
    out.coarse_word = rotated.coarse_word;
  }
};

}  // namespace tgm
