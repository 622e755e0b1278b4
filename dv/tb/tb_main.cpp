#include <cstdlib>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "apb_driver.h"
#include "env.h"
#include "tests.h"

namespace {

void usage() {
  std::printf(
      "usage: Vdorl_top [--seed N] [--traffic random|hit_stream|miss_stream|stash_mix|isolation|malformed:P]\n"
      "                 [--inject data|tag|buffer:Nbit:RATE] [--partitions N] [--cycles N] [--test NAME]\n"
      "                 [--bp P] [--mem-lat N] [--mem-reorder] [--mem-err read|write:RATE] [--mem-poison RATE]\n"
      "                 [--reset-mid] [--measure latency|bandwidth|isolation|missbw|correction|ecc_words]\n"
      "                 [--watchdog N] [--min-words N] [--verbose] [--list-rams]\n");
}

bool parse_inject(const std::string& text, tb::Options& opt) {
  const size_t first = text.find(':');
  const size_t second = text.find(':', first + 1);
  if (first == std::string::npos || second == std::string::npos) return false;
  const std::string kind = text.substr(0, first);
  const int bits = std::atoi(text.c_str() + first + 1);
  if (text.compare(second - 3, 3, "bit") != 0) return false;
  opt.inject_rate = std::atof(text.c_str() + second + 1);
  opt.inject_bits = bits;
  if (kind == "data" && bits >= 1 && bits <= 3) {
    opt.inject_kind = tb::kFaultData;
  } else if (kind == "tag" && bits >= 1 && bits <= 2) {
    opt.inject_kind = tb::kFaultTag;
  } else if (kind == "buffer" && bits == 1) {
    opt.inject_kind = tb::kFaultBuffer;
  } else {
    return false;
  }
  return true;
}

bool parse(int argc, char** argv, tb::Options& opt) {
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("option %s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--seed") {
      opt.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--traffic") {
      opt.traffic = value();
      if (opt.traffic.compare(0, 10, "malformed:") == 0) {
        opt.malformed = std::atof(opt.traffic.c_str() + 10);
        opt.traffic = "random";
      }
    } else if (arg == "--inject") {
      if (!parse_inject(value(), opt)) return false;
    } else if (arg == "--partitions") {
      opt.partitions = std::atoi(value().c_str());
      if (opt.partitions < 1 || opt.partitions > tb::kParts) return false;
    } else if (arg == "--cycles") {
      opt.cycles = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--test") {
      opt.test = value();
    } else if (arg == "--bp") {
      opt.bp = std::atof(value().c_str());
    } else if (arg == "--mem-lat") {
      opt.mem_lat = std::atoi(value().c_str());
    } else if (arg == "--mem-reorder") {
      opt.mem_reorder = true;
    } else if (arg == "--mem-err") {
      const std::string spec = value();
      if (spec.compare(0, 5, "read:") == 0) {
        opt.mem_err_read = std::atof(spec.c_str() + 5);
      } else if (spec.compare(0, 6, "write:") == 0) {
        opt.mem_err_write = std::atof(spec.c_str() + 6);
      } else {
        return false;
      }
    } else if (arg == "--mem-poison") {
      opt.mem_poison = std::atof(value().c_str());
    } else if (arg == "--reset-mid") {
      opt.reset_mid = true;
    } else if (arg == "--measure") {
      opt.measure = value();
    } else if (arg == "--watchdog") {
      opt.watchdog = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--min-words") {
      opt.min_words = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--verbose") {
      opt.verbose = true;
    } else if (arg == "--list-rams") {
      opt.list_rams = true;
    } else {
      std::printf("unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  tb::Options opt;
  if (!parse(argc, argv, opt)) {
    usage();
    return 2;
  }
  tb::g_verbose = opt.verbose;

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(opt.seed & 0x7FFFFFFF));
  context->fatalOnError(false);
  context->errorLimit(1 << 30);

  std::string name = opt.test.empty() ? (opt.measure.empty() ? opt.traffic : "measure " + opt.measure) : opt.test;
  {
    tb::Env env(opt, context.get());
    tb::run_case(env);
    for (const auto& port : env.ports) port->report();
    const tb::Faults& faults = tb::Faults::get();
    const uint64_t injected = faults.count(tb::kFaultData, 1) + faults.count(tb::kFaultData, 2) +
                              faults.count(tb::kFaultData, 3) + faults.count(tb::kFaultTag, 1) +
                              faults.count(tb::kFaultTag, 2) + faults.count(tb::kFaultBuffer, 1);
    if (injected) {
      tb::note("injected: data %llu/%llu/%llu (1/2/3 bits), tag %llu/%llu, buffer %llu",
               (unsigned long long)faults.count(tb::kFaultData, 1), (unsigned long long)faults.count(tb::kFaultData, 2),
               (unsigned long long)faults.count(tb::kFaultData, 3), (unsigned long long)faults.count(tb::kFaultTag, 1),
               (unsigned long long)faults.count(tb::kFaultTag, 2), (unsigned long long)faults.count(tb::kFaultBuffer, 1));
    }
    tb::note("APB: %llu accesses, longest %d wait states", (unsigned long long)env.apb->accesses(),
             env.apb->longest_waits());
    if (env.model.deferred_judged()) {
      tb::note("reads answered before an older write of their port: %llu, %llu of them with that write retried or "
               "refused, %llu returning data that the write would have replaced",
               (unsigned long long)env.model.deferred_judged(), (unsigned long long)env.model.deferred_retried(),
               (unsigned long long)env.model.deferred_old_value());
    }
    std::printf("%s %s seed %llu %s: %llu cycles, %llu responses, %llu reads checked, %d errors\n",
                tb::g_errors ? "FAIL" : "PASS", tb::variant_name(), (unsigned long long)opt.seed, name.c_str(),
                (unsigned long long)tb::g_now, (unsigned long long)env.requests_done,
                (unsigned long long)env.model.checked_reads(), tb::g_errors);
    // the counters belong to the model, so they are written before it is destroyed
#if VM_COVERAGE
    if (const char* path = std::getenv("DORL_COVERAGE_FILE")) context->coveragep()->write(path);
#endif
  }
  std::fflush(stdout);
  return tb::g_errors ? 1 : 0;
}
