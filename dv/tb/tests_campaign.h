// ----------------------------------------------------------------------------
// tests_campaign.h : Poisson fault campaign tests
// ----------------------------------------------------------------------------

#pragma once

#include <string>

class Bench;

// Runs the named campaign on a bench that has not been reset yet. Returns
// false when the name is not a campaign. A failure throws
// std::runtime_error, and status is set to zero when the campaign returns.
bool campaign_test(const std::string& name, Bench& bench, int& status);
