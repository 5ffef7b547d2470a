// Symbol-rate part of the chain, composed per valid vector
#pragma once

#include <memory>
#include <vector>

#include "tg_model.h"
#include "tg_model_cpr.h"
#include "tg_model_demap.h"
#include "tg_model_frm.h"
#include "tg_model_mimo.h"

namespace tgm {

struct ChainConfig {
  MimoConfig mimo;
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
  bool cpr_restart = false;
  bool hunt_enable = true;
};

struct ChainOutput {
  bool block_valid = false;
  FrmOutput block;
  bool beat_valid = false;
  DemapBeat beat;
  bool mimo_lock = false;
  bool cpr_lock = false;
};

// tg_mimo, tg_cpr, tg_frm and the packing of tg_demap, one valid vector at a time.
// tg_foe is not in the chain yet, so the input must carry no frequency offset.
class ChainModel {
 public:
  ChainModel(int ns, const ChainConfig& config)
      : ns_(ns), config_(config), mimo_(ns), cpr_(ns, config.cpr), frm_(ns, config.frm), demap_(ns, config.demap) {}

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
    if (!equalized.defined) return out;

    CprInput c;
    c.x = equalized.x;
    c.y = equalized.y;
    c.suspect = equalized.suspect;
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
    return out;
  }

 private:
  int ns_;
  ChainConfig config_;
  MimoModel mimo_;
  CprModel cpr_;
  FrmModel frm_;
  DemapModel demap_;
};

}  // namespace tgm
