#include "tb_common.h"

namespace tb {

uint64_t g_now = 0;
int g_errors = 0;
bool g_stop = false;
bool g_verbose = false;

namespace {
constexpr int kPrintedErrors = 25;
constexpr int kStopErrors = 200;
}  // namespace

const char* op_name(Op op) {
  switch (op) {
    case Op::Read: return "read";
    case Op::Write: return "write";
    case Op::Stash: return "stash";
    case Op::Clean: return "clean";
    case Op::CleanInv: return "clean-invalidate";
    case Op::Inv: return "invalidate";
  }
  return "?";
}

void fail(const char* fmt, ...) {
  g_errors++;
  if (g_errors <= kPrintedErrors) {
    va_list args;
    va_start(args, fmt);
    std::printf("[%llu] ERROR: ", (unsigned long long)g_now);
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
  } else if (g_errors == kPrintedErrors + 1) {
    std::printf("[%llu] further errors are counted but not printed\n", (unsigned long long)g_now);
  }
  if (g_errors >= kStopErrors) g_stop = true;
}

void note(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

void debug(const char* fmt, ...) {
  if (!g_verbose) return;
  va_list args;
  va_start(args, fmt);
  std::printf("[%llu] ", (unsigned long long)g_now);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

std::string strf(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

// most significant byte first, unselected bytes as '..'
std::string hex_line(const uint8_t* data, uint64_t mask) {
  std::string text;
  for (int i = kLineBytes - 1; i >= 0; i--) {
    if ((mask >> i) & 1) {
      text += strf("%02x", data[i]);
    } else {
      text += "..";
    }
  }
  return text;
}

uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

uint64_t line_addr_of(int slice, int set, uint64_t tag) {
  uint64_t line = (tag << (kInterleaveW + kSetW)) | (uint64_t(set) << kInterleaveW);
  if (kSlices > 1) {
    unsigned acc = unsigned(slice);
    for (int group = 1; group < kLineAddrW / 3; group++) acc ^= unsigned(line >> (3 * group)) & 7u;
    line |= acc & 7u;
  }
  return line & width_mask(kLineAddrW);
}

LineData initial_line(uint64_t line) {
  LineData data;
  for (int word = 0; word < kLineBytes / 8; word++) {
    uint64_t value = mix64(line * 8 + word + 0x51CE0000ull);
    for (int i = 0; i < 8; i++) data[word * 8 + i] = uint8_t(value >> (8 * i));
  }
  return data;
}

uint64_t words_get(const uint32_t* words, int lsb, int width) {
  uint64_t result = 0;
  int done = 0;
  while (done < width) {
    const int bit = lsb + done;
    const int offset = bit & 31;
    const int take = std::min(32 - offset, width - done);
    const uint64_t chunk = (uint64_t(words[bit >> 5]) >> offset) & width_mask(take);
    result |= chunk << done;
    done += take;
  }
  return result;
}

void words_set(uint32_t* words, int lsb, int width, uint64_t value) {
  int done = 0;
  while (done < width) {
    const int bit = lsb + done;
    const int offset = bit & 31;
    const int take = std::min(32 - offset, width - done);
    const uint32_t mask = uint32_t(width_mask(take) << offset);
    const uint32_t chunk = uint32_t(((value >> done) & width_mask(take)) << offset);
    words[bit >> 5] = (words[bit >> 5] & ~mask) | chunk;
    done += take;
  }
}

}  // namespace tb
