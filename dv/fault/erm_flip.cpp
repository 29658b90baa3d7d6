// Single-bit flips of design registers through VPI, called from SystemVerilog

#include <svdpi.h>
#include <vpi_user.h>

#include <cstdlib>
#include <string>
#include <unordered_map>

namespace {

// Handles are looked up once, because a campaign flips the same names many times
std::unordered_map<std::string, vpiHandle> handle_cache;

// Word of an unpacked array or memory, written as name[index]
vpiHandle lookup_uncached(const std::string& path) {
  vpiHandle handle = vpi_handle_by_name(const_cast<char*>(path.c_str()), nullptr);
  if (handle != nullptr || path.empty() || path.back() != ']') return handle;

  size_t open = path.rfind('[');
  if (open == std::string::npos || open == 0) return nullptr;
  std::string digits = path.substr(open + 1, path.size() - open - 2);
  if (digits.empty() || digits.find_first_not_of("0123456789") != std::string::npos) return nullptr;

  std::string base = path.substr(0, open);
  vpiHandle array = vpi_handle_by_name(const_cast<char*>(base.c_str()), nullptr);
  if (array == nullptr) return nullptr;
  return vpi_handle_by_index(array, std::atoi(digits.c_str()));
}

vpiHandle lookup(const char* path) {
  std::string name(path == nullptr ? "" : path);
  auto found = handle_cache.find(name);
  if (found != handle_cache.end()) return found->second;
  vpiHandle handle = lookup_uncached(name);
  if (handle != nullptr) handle_cache[name] = handle;
  return handle;
}

int width_of(vpiHandle handle) {
  int type = vpi_get(vpiType, handle);
  if (type != vpiReg && type != vpiNet && type != vpiRegBit && type != vpiMemoryWord) return -1;
  return vpi_get(vpiSize, handle);
}

// Returns the bit as 0 or 1, or -1 when it cannot be read
int access_bit(const char* path, int bit, bool invert) {
  vpiHandle handle = lookup(path);
  if (handle == nullptr) return -1;
  int width = width_of(handle);
  if (width <= 0 || bit < 0 || bit >= width) return -1;

  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  if (value.value.vector == nullptr) return -1;

  s_vpi_vecval& word = value.value.vector[bit / 32];
  PLI_UINT32 mask = PLI_UINT32(1) << (bit % 32);
  int seen = (word.aval & mask) ? 1 : 0;
  if (!invert) return seen;

  // An X or Z bit is written back as the inverse of its aval bit
  word.aval ^= mask;
  word.bval &= ~mask;
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
  return seen;
}

}  // namespace

extern "C" int erm_flip(const char* path, int bit) {
  int before = access_bit(path, bit, true);
  if (before < 0) return 1;
  return access_bit(path, bit, false) == before ? 2 : 0;
}

extern "C" int erm_flip_width(const char* path) {
  vpiHandle handle = lookup(path);
  if (handle == nullptr) return -1;
  return width_of(handle);
}

extern "C" int erm_flip_peek(const char* path, int bit) { return access_bit(path, bit, false); }
