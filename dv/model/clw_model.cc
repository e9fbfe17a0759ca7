#include "clw_model.h"

#include "clw_predictor.h"
#include "clw_uop_stream.h"

bool ClwState::operator==(const ClwState& other) const {
  return ghist == other.ghist && path == other.path && ras_tos == other.ras_tos && ras == other.ras &&
         fold_index == other.fold_index && fold_tag0 == other.fold_tag0 && fold_tag1 == other.fold_tag1;
}

struct ClwModel::Impl {
  ClwPredictor predictor;
  ClwUopStream uops;
};

ClwModel::ClwModel() : impl_(new Impl) {}

ClwModel::~ClwModel() = default;

void ClwModel::reset() {
  impl_->predictor.reset();
  impl_->uops.reset();
}

void ClwModel::set_useful_period(int period) { impl_->predictor.tage.set_useful_period(period); }

ClwRetireInfo ClwModel::retire(const ClwCommit& commit) {
  ClwRetireInfo info = impl_->predictor.retire(commit);
  info.uops = impl_->uops.add(commit, info.block_start);
  return info;
}

ClwState ClwModel::state() const {
  ClwState state;
  const ClwHistory& history = impl_->predictor.history;
  for (size_t word = 0; word < state.ghist.size(); ++word) {
    state.ghist[word] = history.words()[word];
  }
  state.path = history.path();
  state.ras_tos = impl_->predictor.ras.tos();
  state.ras = impl_->predictor.ras.entries();
  for (int table = 0; table < ClwState::kTables; ++table) {
    state.fold_index[table] = static_cast<uint16_t>(history.fold_index(table));
    state.fold_tag0[table] = static_cast<uint16_t>(history.fold_tag0(table));
    state.fold_tag1[table] = static_cast<uint16_t>(history.fold_tag1(table));
  }
  const ClwLoopPredictor loop = impl_->predictor.loop_after_retired();
  for (int entry = 0; entry < ClwLoopPredictor::kEntries; ++entry) {
    const ClwLoopEntry& trained = loop.entry(entry);
    state.loop[entry] = {trained.valid, trained.tag, trained.iteration, trained.confidence,
                         impl_->predictor.loop_gap(entry)};
  }
  return state;
}

ClwStats ClwModel::stats() const {
  ClwStats stats = impl_->predictor.stats;
  stats.uops = impl_->uops.total();
  stats.fused_pairs = impl_->uops.fused_pairs();
  stats.cracked = impl_->uops.cracked();
  stats.threshold_corners = impl_->predictor.corrector.threshold_corners();
  return stats;
}
