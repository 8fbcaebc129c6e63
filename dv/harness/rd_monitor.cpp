#include "rd_monitor.h"

namespace ctg::harness {

RdMonitor& RdMonitor::instance() {
  static RdMonitor monitor;
  return monitor;
}

#if defined(CTG_RD_MONITOR)
bool RdMonitor::built() { return true; }
#else
bool RdMonitor::built() { return false; }
#endif

}  // namespace ctg::harness

#if defined(CTG_RD_MONITOR)

#include "Vctg_rsp_full__Dpi.h"
#include "svdpi.h"

extern "C" void ctg_rd_cell_seen(unsigned row, unsigned dbin, unsigned power, svBit row_first, svBit row_last,
                                 svBit map_last) {
  ctg::harness::RdCell cell;
  cell.row = row;
  cell.dbin = dbin;
  cell.power = power;
  cell.row_first = row_first;
  cell.row_last = row_last;
  cell.map_last = map_last;
  ctg::harness::RdMonitor::instance().push(cell);
}

#endif
