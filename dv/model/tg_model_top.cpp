// Whole block: register file, sequencer and every unit, one clock cycle at a time
#include "tg_model_top.h"

#include <cmath>

namespace tgm {

namespace {

constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kCommit = 0x00C;
constexpr uint16_t kMode = 0x020;
constexpr uint16_t kSeqCfg = 0x024;
constexpr uint16_t kSeqTimeout = 0x040;
constexpr uint16_t kIngDeskew = 0x100;
constexpr uint16_t kIngCfg = 0x104;
constexpr uint16_t kIngLos = 0x108;
constexpr uint16_t kCdSpec = 0x110;
constexpr uint16_t kCdSwap = 0x114;
constexpr uint16_t kCdInject = 0x11C;
constexpr uint16_t kTrLoop = 0x120;
constexpr uint16_t kTrLock = 0x124;
constexpr uint16_t kMimoStep = 0x130;
constexpr uint16_t kMimoCma = 0x134;
constexpr uint16_t kMimoRde01 = 0x138;
constexpr uint16_t kMimoRde2 = 0x13C;
constexpr uint16_t kMimoCtrl = 0x140;
constexpr uint16_t kSrcCfg = 0x150;
constexpr uint16_t kFoeKappa = 0x160;
constexpr uint16_t kFoeCfg = 0x164;
constexpr uint16_t kFoeDisagree = 0x168;
constexpr uint16_t kCprCfg = 0x170;
constexpr uint16_t kFrmCfg = 0x180;
constexpr uint16_t kDemapCfg = 0x190;
constexpr uint16_t kCoef = 0x1000;

int log2_exact(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

Vector sized(const Vector& v, int lanes) {
  Vector out = v;
  out.resize(lanes);
  return out;
}

bool same(const CprConfig& a, const CprConfig& b) {
  return a.mode == b.mode && a.window == b.window && a.lock_thresh == b.lock_thresh;
}

bool same(const FrmConfig& a, const FrmConfig& b) {
  return a.hunt_thresh == b.hunt_thresh && a.lock_hits == b.lock_hits && a.loss_misses == b.loss_misses;
}

bool same(const DemapConfig& a, const DemapConfig& b) {
  return a.mode == b.mode && a.llr_scale == b.llr_scale && a.mon_win_log2 == b.mon_win_log2;
}

}  // namespace

// Register file

RegisterModel::RegisterModel(int ns) : ns_(ns) {
  const int nsym = ns / 2;
  const int ki = 3 + static_cast<int>(std::floor(std::log2(ns / 8.0) / 2));
  const uint32_t step_log = static_cast<uint32_t>(std::lround(std::log2(nsym / 4.0)));
  const std::map<uint16_t, uint32_t> reset = {
      {kMode, 0},
      {kSeqCfg, 3},
      {kSeqTimeout + 0, 0x00010001},
      {kSeqTimeout + 4, 0x01000100},
      {kSeqTimeout + 8, 0x00200200},
      {kSeqTimeout + 12, 0x01000040},
      {kSeqTimeout + 16, 0x00400040},
      {kSeqTimeout + 20, 0x00200100},
      {kSeqTimeout + 24, 0x01000400},
      {kSeqTimeout + 28, 0x00000040},
      {kIngDeskew, 0},
      {kIngCfg, 10u | (1u << 4) | (4u << 8)},
      {kIngLos, 0x1000u | (16u << 16)},
      {kCdSpec, static_cast<uint32_t>(ns / 2) | (static_cast<uint32_t>(3 * ns) << 16)},
      {kTrLoop, 6u | (static_cast<uint32_t>(ki) << 8) | (16u << 16)},
      {kTrLock, 0x8000u | (0x4000u << 16)},
      {kMimoStep, (12u + step_log) | ((2u + step_log) << 8) | ((12u + step_log) << 16)},
      {kMimoCma, 0x8000},
      {kMimoRde01, 0x8008199Bu},
      {kMimoRde2, 0xE674},
      {kMimoCtrl, 24u | (64u << 8) | (0x0C00u << 16)},
      {kSrcCfg, 8u | (128u << 8) | (4u << 16)},
      {kFoeKappa, 16763},
      {kFoeCfg, 6u | (8u << 8)},
      {kFoeDisagree, 4096},
      {kCprCfg, 8u | (13491u << 16)},
      {kFrmCfg, static_cast<uint32_t>(nsym - nsym / 8) | (3u << 8) | (4u << 12)},
      {kDemapCfg, 32u | (8u << 8)},
  };
  shadow_ = reset;
  active_ = reset;
}

uint32_t RegisterModel::active(uint16_t address) const {
  auto it = active_.find(address);
  return it == active_.end() ? 0 : it->second;
}

bool RegisterModel::write(uint16_t address, uint32_t data, unsigned strobe, bool swap_pending) {
  address &= 0xFFFC;
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if ((strobe >> byte) & 1) mask |= 0xFFu << (8 * byte);

  if (address >= kCoef) {
    const int index = (address - kCoef) / 4;
    if (index >= 8 * ns_ || swap_pending || strobe != 0xF) return false;
    coefficient_ = true;
    coefficient_index_ = index;
    coefficient_data_ = (data & 0x0FFFFFFF) | (parity_invert_ ? 1u << 28 : 0);
    parity_invert_ = false;
    return true;
  }
  if (address == kCdInject) {
    if (strobe & 1) parity_invert_ = (data & 1) != 0;
    return true;
  }
  if (address == kCtrl) {
    ctrl_ = (ctrl_ & ~mask) | (data & mask & 3);
    return true;
  }
  if (address == kCommit) {
    if (data & mask & 1) active_ = shadow_;
    return true;
  }
  if (address == kCdSwap) {
    if (data & mask & 1) swap_request_ = true;
    return true;
  }
  auto it = shadow_.find(address);
  if (it == shadow_.end()) return false;
  it->second = (it->second & ~mask) | (data & mask);
  return true;
}

bool RegisterModel::take_swap_request() {
  bool request = swap_request_;
  swap_request_ = false;
  return request;
}

bool RegisterModel::take_coefficient(int& index, uint32_t& data) {
  bool write = coefficient_;
  index = coefficient_index_;
  data = coefficient_data_;
  coefficient_ = false;
  return write;
}

IngressConfig RegisterModel::ingress(bool seq_conj, bool seq_swap) const {
  IngressConfig c;
  for (int lane = 0; lane < 4; ++lane) c.deskew[lane] = static_cast<int>(field(kIngDeskew, 4 * lane, 4));
  c.dc_shift = static_cast<int>(field(kIngCfg, 0, 4));
  c.gsop_en = field(kIngCfg, 4, 1) != 0;
  c.gsop_period = static_cast<int>(field(kIngCfg, 8, 4));
  c.los_threshold = static_cast<int>(field(kIngLos, 0, 16));
  c.los_window = static_cast<int>(field(kIngLos, 16, 5));
  c.conj = (field(kMode, 1, 1) != 0) != seq_conj;
  c.swap = (field(kMode, 2, 1) != 0) != seq_swap;
  return c;
}

int RegisterModel::spec_lo() const { return static_cast<int>(field(kCdSpec, 0, log2_exact(8 * ns_))); }
int RegisterModel::spec_hi() const { return static_cast<int>(field(kCdSpec, 16, log2_exact(8 * ns_))); }

TrConfig RegisterModel::tr() const {
  TrConfig c;
  c.kp_shift = static_cast<int>(field(kTrLoop, 0, 5));
  c.ki_shift = static_cast<int>(field(kTrLoop, 8, 5));
  c.centroid_weight = static_cast<int>(field(kTrLoop, 16, 8));
  c.lock_on = static_cast<int>(field(kTrLock, 0, 16));
  c.lock_off = static_cast<int>(field(kTrLock, 16, 16));
  return c;
}

MimoConfig RegisterModel::mimo() const {
  MimoConfig c;
  c.mode = field(kMode, 0, 1) ? Mode::qam16 : Mode::qpsk;
  c.mu_shift = static_cast<int>(field(kMimoStep, 0, 5));
  c.step_min = static_cast<int>(field(kMimoStep, 8, 5));
  c.step_max = static_cast<int>(field(kMimoStep, 16, 5));
  c.cma_r2 = static_cast<int>(field(kMimoCma, 0, 16));
  c.rde_r2[0] = static_cast<int>(field(kMimoRde01, 0, 16));
  c.rde_r2[1] = static_cast<int>(field(kMimoRde01, 16, 16));
  c.rde_r2[2] = static_cast<int>(field(kMimoRde2, 0, 16));
  c.center_thresh = static_cast<int>(field(kMimoCtrl, 0, 8));
  c.mucma_gamma = static_cast<int>(field(kMimoCtrl, 8, 8));
  c.lock_thresh = static_cast<int>(field(kMimoCtrl, 16, 16));
  return c;
}

SrcmonConfig RegisterModel::srcmon() const {
  SrcmonConfig c;
  c.win_log2 = static_cast<int>(field(kSrcCfg, 0, 4));
  c.thresh = static_cast<int>(field(kSrcCfg, 8, 8));
  c.count = static_cast<int>(field(kSrcCfg, 16, 4));
  return c;
}

FoeConfig RegisterModel::foe() const {
  FoeConfig c;
  c.mode = field(kMode, 0, 1) ? Mode::qam16 : Mode::qpsk;
  c.kappa = static_cast<int>(field(kFoeKappa, 0, 16));
  c.coarse_avg_log2 = static_cast<int>(field(kFoeCfg, 0, 4));
  c.fine_shift = static_cast<int>(field(kFoeCfg, 8, 5));
  c.disagree_bound = static_cast<int>(field(kFoeDisagree, 0, 16));
  return c;
}

CprConfig RegisterModel::cpr() const {
  CprConfig c;
  c.mode = field(kMode, 0, 1) ? Mode::qam16 : Mode::qpsk;
  c.window = static_cast<int>(field(kCprCfg, 0, 4));
  c.lock_thresh = static_cast<int>(field(kCprCfg, 16, 16));
  return c;
}

FrmConfig RegisterModel::frm() const {
  FrmConfig c;
  c.hunt_thresh = static_cast<int>(field(kFrmCfg, 0, 8));
  c.lock_hits = static_cast<int>(field(kFrmCfg, 8, 4));
  c.loss_misses = static_cast<int>(field(kFrmCfg, 12, 4));
  return c;
}

DemapConfig RegisterModel::demap() const {
  DemapConfig c;
  c.mode = field(kMode, 0, 1) ? Mode::qam16 : Mode::qpsk;
  c.llr_scale = static_cast<int>(field(kDemapCfg, 0, 8));
  c.mon_win_log2 = static_cast<int>(field(kDemapCfg, 8, 5));
  return c;
}

SeqConfig RegisterModel::seq() const {
  SeqConfig c;
  c.enable = enable();
  c.fallback_limit = static_cast<int>(field(kSeqCfg, 0, 4));
  for (int s = 0; s < kSeqStates; ++s) c.timeouts[s] = static_cast<int>(field(kSeqTimeout + 4 * (s / 2), 16 * (s % 2), 16));
  return c;
}

// Block

TopModel::TopModel(int ns)
    : ns_(ns),
      nsym_(ns / 2),
      registers_(ns),
      front_(ns),
      mimo_(ns),
      srcmon_(ns),
      foe_(ns),
      cpr_config_(registers_.cpr()),
      frm_config_(registers_.frm()),
      demap_config_(registers_.demap()) {
  cpr_.reset(new CprModel(ns, cpr_config_));
  frm_.reset(new FrmModel(ns, frm_config_));
  demap_.reset(new DemapModel(ns, demap_config_));
}

SeqLocks TopModel::locks() const {
  SeqLocks l;
  l.los = front_out_.ingress.los;
  l.gsop_settled = front_out_.ingress.gsop_settled;
  l.tr_lock = front_out_.tr.lock;
  l.mimo_lock = mimo_lock_;
  l.src_ok = srcmon_state_.ok;
  l.coarse_done = foe_out_.coarse_done;
  l.fine_lock = foe_out_.fine_lock;
  l.disagree = foe_out_.disagree;
  l.cpr_lock = cpr_out_.lock;
  l.frm_lock = frm_lock_;
  l.frm_conj = frm_conj_;
  return l;
}

// Units whose model takes its configuration once are rebuilt when it changes, which they allow
// only while they are held in restart
void TopModel::check_config(const SeqCommands& commands) {
  CprConfig cpr = registers_.cpr();
  if (!same(cpr, cpr_config_)) {
    if (!commands.cpr_restart) unsupported_ = "tg_cpr configuration changed outside a restart";
    cpr_config_ = cpr;
    cpr_.reset(new CprModel(ns_, cpr_config_));
  }
  FrmConfig frm = registers_.frm();
  if (!same(frm, frm_config_)) {
    if (commands.frm_hunt_en) unsupported_ = "tg_frm configuration changed while hunting";
    frm_config_ = frm;
    frm_.reset(new FrmModel(ns_, frm_config_));
  }
  DemapConfig demap = registers_.demap();
  if (!same(demap, demap_config_)) {
    if (!demap_->idle()) unsupported_ = "tg_demap configuration changed with a block in flight";
    demap_config_ = demap;
    demap_->set_config(demap_config_);
  }
}

// Units under the datapath reset. The register file, tg_cdc's banks and a beat already on the
// port survive SOFT_RST, and rst_n clears them too. tg_demap takes SOFT_RST as CTRL holds it,
// one cycle ahead of the other units, because no new beat may leave once the bit is set.
void TopModel::reset_datapath(bool hard, bool tready) {
  FrontCycleInput f;
  f.reset = true;
  f.csr_reset = hard;
  if (!hard) {
    f.cdc.coef_write = registers_.take_coefficient(f.cdc.coef_addr, f.cdc.coef_data);
    f.cdc.swap_req = registers_.take_swap_request();
  }
  swap_requested_ = f.cdc.swap_req;
  f.cdc.spec_lo = registers_.spec_lo();
  f.cdc.spec_hi = registers_.spec_hi();
  front_out_ = front_.cycle(f);

  seq_.reset();
  mimo_ = MimoModel(ns_);
  srcmon_ = SrcmonModel(ns_);
  foe_ = FoeModel(ns_);
  cpr_.reset(new CprModel(ns_, cpr_config_));
  frm_.reset(new FrmModel(ns_, frm_config_));
  mimo_valid_ = mimo_pending_ = false;
  mimo_out_ = mimo_next_ = MimoOutput();
  mimo_lock_ = false;
  mimo_centroid_ = 0;
  srcmon_adv_ = srcmon_restart_ = false;
  srcmon_state_ = SrcmonState();
  foe_out_ = FoeCycleOutput();
  foe_out_real_ = false;
  foe_real_.clear();
  cpr_real_.clear();
  cpr_valid_ = false;
  cpr_out_ = CprOutput();
  frm_valid_ = false;
  frm_out_ = FrmOutput();
  frm_lock_ = false;
  frm_conj_ = false;
  pilot_lane_x_ = pilot_lane_y_ = 0;

  if (hard) {
    demap_.reset(new DemapModel(ns_, demap_config_));
    demap_out_ = DemapCycleOutput();
    presented_ = false;
  } else {
    DemapCycleInput d;
    d.soft_rst = registers_.soft_reset();
    d.lock_down = true;
    d.out_enable = false;
    d.tready = tready;
    demap_out_ = demap_->cycle(d);
  }
}

void TopModel::cycle(long number, bool adc_valid, const AdcVector& adc, bool tready, bool rst_n) {
  if (!rst_n) registers_ = RegisterModel(ns_);
  const bool reset = datapath_reset_ || !rst_n;
  datapath_reset_ = !rst_n || registers_.soft_reset();
  if (reset) {
    check_config(SeqCommands());
    // A beat held on the port through SOFT_RST can still transfer, flagged
    if (rst_n && demap_out_.tvalid) {
      if (!presented_) port_tuser_ = true;
      if (tready) beats_.push_back({number, demap_out_.beat, port_tuser_});
    }
    presented_ = rst_n && demap_out_.tvalid && !tready;
    const bool leaving = seq_.state() != kSeqIdle;
    reset_datapath(!rst_n, tready);
    if (leaving) trace_.states.push_back({number + 1, kSeqIdle});
    return;
  }

  const SeqLocks l = locks();
  const SeqCommands cmds = seq_.commands();
  const bool out_enable = seq_.out_enable(l);
  check_config(cmds);

  // A beat is flagged by a lock that is down in the first cycle it is presented, and keeps that
  // flag while it waits
  if (demap_out_.tvalid) {
    if (!presented_) port_tuser_ = demap_out_.tuser || !out_enable;
    if (tready) beats_.push_back({number, demap_out_.beat, port_tuser_});
  }
  presented_ = demap_out_.tvalid && !tready;

  // Front, with the requests of the latest write
  FrontCycleInput f;
  f.adc_valid = adc_valid;
  f.adc = adc;
  f.coarse_word = foe_out_.coarse_word;
  f.ingress = registers_.ingress(cmds.conj, cmds.swap);
  f.cdc.coef_write = registers_.take_coefficient(f.cdc.coef_addr, f.cdc.coef_data);
  f.cdc.swap_req = registers_.take_swap_request();
  swap_requested_ = f.cdc.swap_req;
  f.cdc.spec_lo = registers_.spec_lo();
  f.cdc.spec_hi = registers_.spec_hi();
  f.tr.config = registers_.tr();
  f.tr.restart = cmds.tr_restart;
  f.tr.freewheel = cmds.tr_freewheel;
  f.tr.mimo_centroid = mimo_centroid_;
  f.tr.mimo_lock = mimo_lock_;
  FrontCycleOutput front = front_.cycle(f);

  // tg_srcmon reads tg_mimo's output register in the cycle after each advance
  SrcmonState srcmon = srcmon_state_;
  if (srcmon_adv_) {
    srcmon = srcmon_.step(sized(mimo_out_.x, nsym_), sized(mimo_out_.y, nsym_), registers_.srcmon(), srcmon_restart_);
  }

  // tg_mimo: the block of the previous step leaves after this edge
  bool mimo_reset_idle = false;
  bool mimo_valid = mimo_pending_;
  MimoOutput mimo_out = mimo_pending_ ? mimo_next_ : mimo_out_;
  bool adv = front_out_.tr.valid;
  if (adv) {
    MimoInput m;
    m.x = sized(front_out_.tr.x, ns_);
    m.y = sized(front_out_.tr.y, ns_);
    m.suspect = front_out_.tr.suspect;
    m.taps_reset = cmds.mimo_taps_reset;
    m.hold = cmds.mimo_hold;
    m.center_en = cmds.mimo_center_en;
    m.y_restart = cmds.mimo_y_restart;
    m.mucma_en = cmds.mimo_mucma_en;
    m.mucma_corr = srcmon.corr;
    m.config = registers_.mimo();
    mimo_next_ = mimo_.step(m);
  } else if (cmds.mimo_taps_reset) {
    mimo_.taps_reset_idle(registers_.mimo());
    mimo_reset_idle = true;
  }
  mimo_pending_ = adv;

  // tg_foe, with the source flag of the top level on tg_mimo's vectors
  FoeCycleInput o;
  o.valid = mimo_valid_;
  o.suspect = mimo_out_.suspect || !srcmon_state_.ok;
  o.x = sized(mimo_out_.x, nsym_);
  o.y = sized(mimo_out_.y, nsym_);
  o.spec_valid = front_out_.cdc.spec_valid;
  o.spec_pos = front_out_.cdc.spec_pos;
  o.spec_neg = front_out_.cdc.spec_neg;
  o.pilot_valid = frm_lock_;
  o.pilot_lane_x = pilot_lane_x_;
  o.pilot_lane_y = pilot_lane_y_;
  o.coarse_run = cmds.foe_coarse_run;
  o.fine_en = cmds.foe_fine_en;
  o.freq_hold = cmds.foe_freq_hold;
  o.restart = cmds.tr_restart;
  o.front_valid = front_out_.ingress.valid;
  o.config = registers_.foe();
  FoeCycleOutput foe = foe_.cycle(o);
  if (o.valid) foe_real_.push_back(mimo_out_.defined);
  const bool foe_real = foe.valid && foe.defined && foe.vector >= 0 &&
                        foe.vector < static_cast<long>(foe_real_.size()) && foe_real_[foe.vector];

  // tg_cpr
  bool cpr_valid = false;
  CprOutput cpr = cpr_out_;
  if (foe_out_.valid) {
    CprInput c;
    c.x = sized(foe_out_.x, nsym_);
    c.y = sized(foe_out_.y, nsym_);
    c.suspect = foe_out_.suspect;
    c.restart = cmds.cpr_restart;
    cpr = cpr_->step(c);
    cpr_valid = true;
    cpr_real_.push_back(foe_out_real_);
  } else if (cmds.cpr_restart) {
    cpr_->restart_idle();
    cpr.lock = false;
  }

  // tg_frm
  bool frm_valid = false;
  FrmOutput frm = frm_out_;
  if (cpr_valid_) {
    FrmInput in;
    in.x = sized(cpr_out_.x, nsym_);
    in.y = sized(cpr_out_.y, nsym_);
    in.suspect = cpr_out_.suspect;
    in.hunt_enable = cmds.frm_hunt_en;
    frm = frm_->step(in);
    frm_valid = frm.valid;
    frm_lock_ = frm.lock;
    frm_conj_ = (frm.hypothesis & 1) != 0;
    pilot_lane_x_ = frm.pilot_lane_x;
    pilot_lane_y_ = frm.pilot_lane_y;
  }

  // tg_demap
  DemapCycleInput d;
  d.valid = frm_valid_;
  if (frm_valid_) {
    d.block.suspect = frm_out_.suspect;
    d.block.header = frm_out_.header;
    d.block.last = frm_out_.last;
    d.block.x = frm_out_.x;
    d.block.y = frm_out_.y;
    d.block.x_ref = frm_out_.x_ref;
    d.block.y_ref = frm_out_.y_ref;
  }
  d.lock_down = !out_enable;
  d.out_enable = out_enable;
  d.tready = tready;
  d.soft_rst = registers_.soft_reset();
  demap_out_ = demap_->cycle(d);

  seq_.clock(l, registers_.seq());
  if (seq_.state_change()) trace_.states.push_back({number + 1, seq_.state()});

  // Outputs after the edge
  front_out_ = front;
  srcmon_state_ = srcmon;
  srcmon_adv_ = adv;
  srcmon_restart_ = cmds.src_restart;
  mimo_valid_ = mimo_valid;
  mimo_out_ = mimo_out;
  if (mimo_valid) {
    mimo_lock_ = mimo_out.lock;
    mimo_centroid_ = mimo_out.centroid;
  }
  if (mimo_reset_idle) mimo_lock_ = false;
  foe_out_ = foe;
  foe_out_real_ = foe_real;
  cpr_valid_ = cpr_valid;
  cpr_out_ = cpr;
  frm_valid_ = frm_valid;
  frm_out_ = frm;

  if (keep_trace) {
    if (mimo_valid && mimo_out.defined) trace_.mimo.push_back({number + 1, mimo_out.x, mimo_out.y, mimo_out.suspect});
    if (foe_real) trace_.foe.push_back({number + 1, foe.x, foe.y, foe.suspect});
    if (cpr_valid && cpr.defined && cpr.vector >= 0 && cpr.vector < static_cast<long>(cpr_real_.size()) &&
        cpr_real_[cpr.vector])
      trace_.cpr.push_back({number + 1, cpr.x, cpr.y, cpr.suspect});
  }
}

}  // namespace tgm
