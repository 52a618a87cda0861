#include "fj_model_csr.h"

namespace fj {
namespace model {

namespace {

constexpr uint32_t kGlobalBlock = 0x1000;
constexpr uint32_t kChannelStride = 0x100;

// Shadow word index of a channel offset, or -1
int shadow_index(uint32_t offset) {
  if (offset >= FJ_CFG_FORMAT && offset <= FJ_CFG_QSTEP7) return (offset - FJ_CFG_FORMAT) / 4;
  return -1;
}

int ring_index(uint32_t offset) {
  switch (offset) {
    case FJ_OUT_RING_BASE: return 0;
    case FJ_OUT_RING_SIZE: return 1;
    case FJ_COEF_RING_BASE: return 2;
    case FJ_COEF_RING_SIZE: return 3;
    case FJ_CODED_RING_BASE: return 4;
    case FJ_CODED_RING_SIZE: return 5;
    default: return -1;
  }
}

int staging_index(uint32_t offset) {
  if (offset >= FJ_DESC_PLANE0 && offset <= FJ_DESC_TAG) return (offset - FJ_DESC_PLANE0) / 4;
  return -1;
}

uint8_t status_event(uint8_t status) {
  switch (status) {
    case kStatusConfig: return FJ_INT_STATUS_CONFIG_MASK;
    case kStatusBudget: return FJ_INT_STATUS_BUDGET_MASK;
    case kStatusAxi: return FJ_INT_STATUS_AXI_MASK;
    case kStatusRing: return FJ_INT_STATUS_RING_MASK;
    default: return 0;
  }
}

constexpr uint8_t kEventMask = 0x7f;

}  // namespace

RegisterInfo global_register(uint32_t offset) {
  switch (offset) {
    case FJ_ID: return {Access::kRO, FJ_ID_RESET, FJ_ID_VALUE_MASK};
    case FJ_VERSION: return {Access::kRO, FJ_VERSION_RESET, FJ_VERSION_MINOR_MASK | FJ_VERSION_MAJOR_MASK};
    case FJ_IRQ_PENDING: return {Access::kRO, FJ_IRQ_PENDING_RESET, FJ_IRQ_PENDING_IRQ_MASK};
    case FJ_CAPS:
      return {Access::kRO, FJ_CAPS_RESET,
              FJ_CAPS_SLOTS_MASK | FJ_CAPS_CODERS_MASK | FJ_CAPS_LAYERS_MASK | FJ_CAPS_LEVELS_MASK |
                  FJ_CAPS_CHANNELS_MASK};
    default: return {Access::kNone, 0, 0};
  }
}

RegisterInfo channel_register(uint32_t offset) {
  switch (offset) {
    case FJ_CH_CTRL: return {Access::kRW, FJ_CH_CTRL_RESET, FJ_CH_CTRL_ENABLE_MASK};
    case FJ_CH_STATUS:
      return {Access::kRO, FJ_CH_STATUS_RESET,
              FJ_CH_STATUS_BUSY_MASK | FJ_CH_STATUS_DESC_COUNT_MASK | FJ_CH_STATUS_COMPL_COUNT_MASK |
                  FJ_CH_STATUS_PENDING_MASK | FJ_CH_STATUS_IN_FLIGHT_MASK};
    case FJ_INT_STATUS: return {Access::kW1C, FJ_INT_STATUS_RESET, kEventMask};
    case FJ_INT_ENABLE: return {Access::kRW, FJ_INT_ENABLE_RESET, kEventMask};
    case FJ_CFG_FORMAT:
      return {Access::kRWS, FJ_CFG_FORMAT_RESET,
              FJ_CFG_FORMAT_FORMAT_MASK | FJ_CFG_FORMAT_DEPTH_MASK | FJ_CFG_FORMAT_MCT_MASK |
                  FJ_CFG_FORMAT_FILTER_MASK | FJ_CFG_FORMAT_LEVELS_MASK | FJ_CFG_FORMAT_BLOCK32_MASK |
                  FJ_CFG_FORMAT_LAYERS_M1_MASK | FJ_CFG_FORMAT_ORDER_MASK | FJ_CFG_FORMAT_TILE_PARTS_MASK};
    case FJ_CFG_FRAME_SIZE:
      return {Access::kRWS, FJ_CFG_FRAME_SIZE_RESET, FJ_CFG_FRAME_SIZE_WIDTH_MASK | FJ_CFG_FRAME_SIZE_HEIGHT_MASK};
    case FJ_CFG_TILE_SIZE:
      return {Access::kRWS, FJ_CFG_TILE_SIZE_RESET, FJ_CFG_TILE_SIZE_WIDTH_MASK | FJ_CFG_TILE_SIZE_HEIGHT_MASK};
    case FJ_CFG_IMAGE_OFFSET:
      return {Access::kRWS, FJ_CFG_IMAGE_OFFSET_RESET, FJ_CFG_IMAGE_OFFSET_X_MASK | FJ_CFG_IMAGE_OFFSET_Y_MASK};
    case FJ_CFG_TILE_OFFSET:
      return {Access::kRWS, FJ_CFG_TILE_OFFSET_RESET, FJ_CFG_TILE_OFFSET_X_MASK | FJ_CFG_TILE_OFFSET_Y_MASK};
    case FJ_CFG_PRECINCT0: return {Access::kRWS, FJ_CFG_PRECINCT0_RESET, 0xffffffffu};
    case FJ_CFG_PRECINCT1:
      return {Access::kRWS, FJ_CFG_PRECINCT1_RESET, FJ_CFG_PRECINCT1_R4_MASK | FJ_CFG_PRECINCT1_R5_MASK};
    case FJ_CFG_QUANT: return {Access::kRWS, FJ_CFG_QUANT_RESET, FJ_CFG_QUANT_GUARD_MASK};
    case FJ_CFG_BUDGET: return {Access::kRWS, FJ_CFG_BUDGET_RESET, FJ_CFG_BUDGET_BYTES_MASK};
    case FJ_CFG_THRESHOLD:
      return {Access::kRWS, FJ_CFG_THRESHOLD_RESET, FJ_CFG_THRESHOLD_VALUE_MASK | FJ_CFG_THRESHOLD_LOAD_MASK};
    case FJ_CFG_LAYER_OFFSET: return {Access::kRWS, FJ_CFG_LAYER_OFFSET_RESET, 0xffffffffu};
    case FJ_CFG_SCHED:
      return {Access::kRWS, FJ_CFG_SCHED_RESET,
              FJ_CFG_SCHED_WEIGHT_MASK | FJ_CFG_SCHED_COMMON_CAP_MASK | FJ_CFG_SCHED_JOB_CAP_MASK};
    case FJ_CFG_QSTEP0:
    case FJ_CFG_QSTEP1:
    case FJ_CFG_QSTEP2:
    case FJ_CFG_QSTEP3:
    case FJ_CFG_QSTEP4:
    case FJ_CFG_QSTEP5:
    case FJ_CFG_QSTEP6:
    case FJ_CFG_QSTEP7: return {Access::kRWS, FJ_CFG_QSTEP0_RESET, 0xffffffffu};
    case FJ_OUT_RING_BASE:
    case FJ_OUT_RING_SIZE:
    case FJ_COEF_RING_BASE:
    case FJ_COEF_RING_SIZE:
    case FJ_CODED_RING_BASE:
    case FJ_CODED_RING_SIZE: return {Access::kRWL, 0, 0xffffffffu};
    case FJ_OUT_RING_WRPTR: return {Access::kRO, 0, 0xffffffffu};
    case FJ_OUT_RING_RDPTR: return {Access::kRW, 0, 0xffffffffu};
    case FJ_DESC_PLANE0:
    case FJ_DESC_PLANE1:
    case FJ_DESC_PLANE2:
    case FJ_DESC_TAG: return {Access::kRW, 0, 0xffffffffu};
    case FJ_DESC_STRIDE0:
    case FJ_DESC_STRIDE1:
    case FJ_DESC_STRIDE2: return {Access::kRW, 0, FJ_DESC_STRIDE0_BYTES_MASK};
    case FJ_DESC_PUSH: return {Access::kWO, 0, FJ_DESC_PUSH_APPLY_MASK};
    case FJ_COMPL_TAG:
    case FJ_COMPL_OFFSET:
    case FJ_COMPL_LENGTH: return {Access::kRO, 0, 0xffffffffu};
    case FJ_COMPL_STATUS:
      return {Access::kRO, 0,
              FJ_COMPL_STATUS_STATUS_MASK | FJ_COMPL_STATUS_CODER_OVERFLOW_MASK | FJ_COMPL_STATUS_CLIP_MASK |
                  FJ_COMPL_STATUS_VALID_MASK};
    case FJ_COMPL_POP: return {Access::kWO, 0, FJ_COMPL_POP_POP_MASK};
    case FJ_CH_THRESHOLD: return {Access::kRO, 0, FJ_CH_THRESHOLD_VALUE_MASK};
    default: return {Access::kNone, 0, 0};
  }
}

void CsrModel::reset() {
  for (Channel& channel : channels_) {
    channel.ctrl = 0;
    channel.int_status = 0;
    channel.int_enable = 0;
    for (unsigned word = 0; word < kShadowWords; ++word)
      channel.shadow[word] = channel_register(FJ_CFG_FORMAT + 4 * word).reset;
    channel.active = channel.shadow;
    channel.pending_copy = channel.shadow;
    channel.pending_valid = false;
    channel.rings.fill(0);
    channel.read_pointer = 0;
    channel.write_pointer = 0;
    channel.staging.fill(0);
    channel.descriptors.clear();
    channel.completions.clear();
    channel.sequence = 0;
    for (FrameContext& context : channel.contexts) context.fill(0);
    channel.context_written.fill(false);
    channel.frames_in_flight = 0;
    channel.start_pending = false;
    channel.threshold = 0;
  }
}

uint32_t CsrModel::irq_levels() const {
  uint32_t levels = 0;
  for (unsigned c = 0; c < kChannels; ++c)
    if (irq_level(c)) levels |= 1u << c;
  return levels;
}

uint8_t CsrModel::write(uint32_t address, uint32_t data, uint8_t strobe) {
  address &= 0xfffcu;
  if (address < kGlobalBlock) return kRespOkay;  // global registers are all RO
  const uint32_t channel = (address - kGlobalBlock) / kChannelStride;
  if (channel >= kChannels) return kRespOkay;
  return write_channel(channels_[channel], address % kChannelStride, data, strobe);
}

uint8_t CsrModel::write_channel(Channel& channel, uint32_t offset, uint32_t data, uint8_t strobe) {
  const RegisterInfo info = channel_register(offset);
  const uint32_t bytes = strobe_mask(strobe);
  const auto merge = [&](uint32_t old) { return ((old & ~bytes) | (data & bytes)) & info.mask; };

  switch (info.access) {
    case Access::kNone:
    case Access::kRO: return kRespOkay;

    case Access::kW1C:
      channel.int_status &= ~static_cast<uint8_t>(data & bytes & info.mask);
      return kRespOkay;

    case Access::kWO:
      if (offset == FJ_DESC_PUSH) {
        // APPLY is taken from the data whatever the strobes, as for any WO write
        const bool apply = data & FJ_DESC_PUSH_APPLY_MASK;
        if (channel.descriptors.size() >= kDescDepth) return kRespSlvErr;
        if (apply && channel.pending_valid) return kRespSlvErr;
        channel.descriptors.push_back(Descriptor{channel.staging, apply});
        if (apply) {
          channel.pending_copy = channel.shadow;
          channel.pending_valid = true;
        }
        return kRespOkay;
      }
      if (channel.completions.empty()) return kRespSlvErr;
      channel.completions.pop_front();
      return kRespOkay;

    case Access::kRWL: {
      if ((channel.ctrl & 1u) || channel_busy(channel)) return kRespSlvErr;
      const int ring = ring_index(offset);
      channel.rings[ring] = merge(channel.rings[ring]);
      if (offset == FJ_OUT_RING_BASE || offset == FJ_OUT_RING_SIZE) channel.read_pointer = channel.write_pointer = 0;
      return kRespOkay;
    }

    case Access::kRWS: channel.shadow[shadow_index(offset)] = merge(channel.shadow[shadow_index(offset)]); return kRespOkay;

    case Access::kRW:
      if (offset == FJ_CH_CTRL) {
        channel.ctrl = merge(channel.ctrl);
      } else if (offset == FJ_INT_ENABLE) {
        channel.int_enable = static_cast<uint8_t>(merge(channel.int_enable));
      } else if (offset == FJ_OUT_RING_RDPTR) {
        const uint32_t value = merge(channel.read_pointer);
        if (value % 16 != 0 || value >= channel.rings[1]) return kRespSlvErr;
        channel.read_pointer = value;
      } else {
        const int index = staging_index(offset);
        channel.staging[index] = merge(channel.staging[index]);
      }
      return kRespOkay;
  }
  return kRespOkay;
}

uint32_t CsrModel::read(uint32_t address) const {
  address &= 0xfffcu;
  if (address < kGlobalBlock) {
    if (address == FJ_IRQ_PENDING) return irq_levels();
    return global_register(address).reset;
  }
  const uint32_t channel = (address - kGlobalBlock) / kChannelStride;
  if (channel >= kChannels) return 0;
  return read_channel(channels_[channel], address % kChannelStride);
}

uint32_t CsrModel::read_channel(const Channel& channel, uint32_t offset) const {
  const Completion* head = channel.completions.empty() ? nullptr : &channel.completions.front();
  switch (offset) {
    case FJ_CH_CTRL: return channel.ctrl;
    case FJ_CH_STATUS:
      return (channel_busy(channel) ? FJ_CH_STATUS_BUSY_MASK : 0) |
             uint32_t(channel.descriptors.size()) << FJ_CH_STATUS_DESC_COUNT_SHIFT |
             uint32_t(channel.completions.size()) << FJ_CH_STATUS_COMPL_COUNT_SHIFT |
             (channel.pending_valid ? FJ_CH_STATUS_PENDING_MASK : 0) |
             (uint32_t(channel.frames_in_flight) << FJ_CH_STATUS_IN_FLIGHT_SHIFT & FJ_CH_STATUS_IN_FLIGHT_MASK);
    case FJ_INT_STATUS: return channel.int_status;
    case FJ_INT_ENABLE: return channel.int_enable;
    case FJ_OUT_RING_WRPTR: return channel.write_pointer;
    case FJ_OUT_RING_RDPTR: return channel.read_pointer;
    case FJ_COMPL_TAG: return head ? head->tag : 0;
    case FJ_COMPL_OFFSET: return head ? head->offset : 0;
    case FJ_COMPL_LENGTH: return head ? head->length : 0;
    case FJ_COMPL_STATUS:
      return head ? (head->status & FJ_COMPL_STATUS_STATUS_MASK) |
                        (head->coder_overflow ? FJ_COMPL_STATUS_CODER_OVERFLOW_MASK : 0) |
                        (head->clip ? FJ_COMPL_STATUS_CLIP_MASK : 0) | FJ_COMPL_STATUS_VALID_MASK
                  : 0;
    case FJ_CH_THRESHOLD: return channel.threshold;
    default: break;
  }
  const int shadow = shadow_index(offset);
  if (shadow >= 0) return channel.shadow[shadow];
  const int ring = ring_index(offset);
  if (ring >= 0) return channel.rings[ring];
  const int staging = staging_index(offset);
  if (staging >= 0) return channel.staging[staging];
  return 0;  // WO and unmapped
}

void CsrModel::start(unsigned index, unsigned context) {
  Channel& channel = channels_[index];
  if (channel.descriptors.empty()) return;
  const Descriptor descriptor = channel.descriptors.front();
  channel.descriptors.pop_front();
  if (descriptor.apply) {
    channel.active = channel.pending_copy;
    channel.pending_valid = false;
  }

  FrameContext& words = channel.contexts[context];
  for (unsigned word = 0; word < kShadowWords; ++word) words[FJ_FC_FORMAT + word] = channel.active[word];
  for (unsigned ring = 0; ring < 6; ++ring) words[FJ_FC_OUT_RING_BASE + ring] = channel.rings[ring];
  for (unsigned word = 0; word < 7; ++word) words[FJ_FC_PLANE0 + word] = descriptor.words[word];
  words[FJ_FC_SEQ] = channel.sequence++;
  words[FJ_FC_FLAGS] = descriptor.apply ? 1u : 0u;
  channel.context_written[context] = true;
}

void CsrModel::complete(const Completion& entry) {
  Channel& channel = channels_[entry.channel];
  channel.completions.push_back(entry);
  channel.int_status |= FJ_INT_STATUS_DONE_MASK | status_event(entry.status);
  // the entry's own flags raise their sticky bits too, as every status of a frame reaches INT_STATUS
  if (entry.coder_overflow) channel.int_status |= FJ_INT_STATUS_CODER_OVERFLOW_MASK;
  if (entry.clip) channel.int_status |= FJ_INT_STATUS_CLIP_MASK;
}

void CsrModel::event(unsigned channel, uint8_t bits) { channels_[channel].int_status |= bits & kEventMask; }

}  // namespace model
}  // namespace fj
