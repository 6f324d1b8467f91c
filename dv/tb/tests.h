// ----------------------------------------------------------------------------
// tests.h : top-level test table
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

class Bench;

struct TestCase {
  std::string                 name;
  int64_t                     budget;  // cycles before the watchdog fires
  std::function<void(Bench&)> body;
};

const std::vector<TestCase>& test_list();
