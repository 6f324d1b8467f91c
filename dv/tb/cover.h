// ----------------------------------------------------------------------------
// cover.h : named cover points seen at the ports
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>

class Cover {
 public:
  Cover();

  void hit(const std::string& name) { ++counts_[name]; }
  void print() const {
    for (const auto& entry : counts_) {
      std::printf("COVER %s %llu\n", entry.first.c_str(),
                  static_cast<unsigned long long>(entry.second));
    }
  }

 private:
  std::map<std::string, uint64_t> counts_;
};

std::string burst_cover_name(bool write, uint32_t burst, uint32_t size, uint32_t len);
