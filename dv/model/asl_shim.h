// ============================================================================
// asl_shim.h : fabric shim fields, version 2
// ============================================================================
#pragma once

#include <cstdint>

namespace asl {

// -------------------------------------------------------------- layout
constexpr uint32_t kShimVersion    = 2;
constexpr int      kShimPtagLsb    = 0;
constexpr int      kShimPcongLsb   = 6;
constexpr int      kShimKindLsb    = 9;
constexpr int      kShimPayloadLsb = 11;
constexpr int      kShimLeafLsb    = 20;
constexpr int      kShimVersionLsb = 30;

enum ShimKind : uint8_t {
  kShimNone   = 0,
  kShimPair   = 1,
  kShimStamp  = 2,
  kShimReport = 3,
};

// -------------------------------------------------------------- building
inline uint32_t shim_word(uint16_t source_leaf, uint8_t path_tag, uint8_t path_cong, uint8_t kind,
                          uint16_t payload, uint32_t version = kShimVersion) {
  return (static_cast<uint32_t>(path_tag & 0x3F) << kShimPtagLsb) |
         (static_cast<uint32_t>(path_cong & 0x7) << kShimPcongLsb) |
         (static_cast<uint32_t>(kind & 0x3) << kShimKindLsb) |
         (static_cast<uint32_t>(payload & 0x1FF) << kShimPayloadLsb) |
         (static_cast<uint32_t>(source_leaf & 0x3FF) << kShimLeafLsb) |
         ((version & 0x3) << kShimVersionLsb);
}

inline uint16_t pair_payload(uint8_t feedback_tag, uint8_t feedback_metric) {
  return static_cast<uint16_t>((feedback_tag & 0x3F) | ((feedback_metric & 0x7) << 6));
}

inline uint32_t shim_none(uint16_t leaf, uint8_t tag, uint8_t cong) {
  return shim_word(leaf, tag, cong, kShimNone, 0);
}
inline uint32_t shim_pair(uint16_t leaf, uint8_t tag, uint8_t cong, uint8_t ftag, uint8_t fmetric) {
  return shim_word(leaf, tag, cong, kShimPair, pair_payload(ftag, fmetric));
}
inline uint32_t shim_stamp(uint16_t leaf, uint8_t tag, uint8_t cong, uint16_t stamp) {
  return shim_word(leaf, tag, cong, kShimStamp, stamp);
}
inline uint32_t shim_report(uint16_t leaf, uint8_t tag, uint8_t cong, uint16_t skew) {
  return shim_word(leaf, tag, cong, kShimReport, skew);
}

// -------------------------------------------------------------- fields
inline uint8_t  shim_tag(uint32_t w) { return (w >> kShimPtagLsb) & 0x3F; }
inline uint8_t  shim_cong(uint32_t w) { return (w >> kShimPcongLsb) & 0x7; }
inline uint8_t  shim_kind(uint32_t w) { return (w >> kShimKindLsb) & 0x3; }
inline uint16_t shim_payload(uint32_t w) { return (w >> kShimPayloadLsb) & 0x1FF; }
inline uint8_t  shim_ftag(uint32_t w) { return shim_payload(w) & 0x3F; }
inline uint8_t  shim_fmetric(uint32_t w) { return (shim_payload(w) >> 6) & 0x7; }
inline uint16_t shim_leaf(uint32_t w) { return (w >> kShimLeafLsb) & 0x3FF; }
inline uint32_t shim_version(uint32_t w) { return (w >> kShimVersionLsb) & 0x3; }

}  // namespace asl
