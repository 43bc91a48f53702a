#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "gdv_events.h"

namespace gdv {
namespace model {

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

inline const char* resp_name(Resp resp) {
  switch (resp) {
    case Resp::okay:
      return "OKAY";
    case Resp::exokay:
      return "EXOKAY";
    case Resp::slverr:
      return "SLVERR";
    case Resp::decerr:
      return "DECERR";
  }
  return "?";
}

inline uint32_t word_at(const uint8_t* bytes) {
  return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 | uint32_t(bytes[3]) << 24;
}

}  // namespace model
}  // namespace gdv
