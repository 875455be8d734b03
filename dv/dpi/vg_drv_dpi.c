/* DPI-C bridge between the C driver (sw/vg_mac_drv.c) and the top-level testbench.
 * The driver runs in a thread of its own; its register accessors (struct vg_mac rd/wr)
 * post one access at a time and wait. The SystemVerilog test polls for the access
 * (vg_drv_poll), performs it on the APB agent and answers (vg_drv_reply), so every driver
 * call reaches the design as real APB transfers. A test step is one driver call (or a
 * short sequence) chosen by number in vg_drv_begin; its return code comes back with the
 * "done" poll. The steps' arguments are the values the test's checks expect (see
 * dv/tests/top/vg_test_drv.sv).
 */
#include <pthread.h>
#include <stddef.h>
#include <stdint.h>
#include <string.h>
#include <time.h>

#include "vg_mac_drv.h"
#include "vg_regs.h"

enum { REQ_NONE = 0, REQ_READ = 1, REQ_WRITE = 2, REQ_DONE = 3 };

static pthread_mutex_t mtx = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t cv = PTHREAD_COND_INITIALIZER;
static int req_kind;         /* REQ_* posted by the driver thread */
static uint32_t req_addr;
static uint32_t req_data;
static int resp_ready;       /* the test has answered the posted access */
static uint32_t resp_data;
static int step_rc;
static int step_no;
static uint32_t step_arg;
static struct vg_mac dev;
static pthread_t thr;
static int thr_running;

/* one access from the driver thread: post it and wait for the answer */
static uint32_t drv_access(int kind, uint32_t addr, uint32_t data)
{
  uint32_t v;

  pthread_mutex_lock(&mtx);
  req_kind = kind;
  req_addr = addr;
  req_data = data;
  resp_ready = 0;
  pthread_cond_broadcast(&cv);
  while (!resp_ready) {
    pthread_cond_wait(&cv, &mtx);
  }
  v = resp_data;
  pthread_mutex_unlock(&mtx);
  return v;
}

static uint32_t hook_rd(void *ctx, uint32_t offset)
{
  (void)ctx;
  return drv_access(REQ_READ, offset, 0u);
}

static void hook_wr(void *ctx, uint32_t offset, uint32_t value)
{
  (void)ctx;
  (void)drv_access(REQ_WRITE, offset, value);
}

/* the station, a unicast entry and a multicast group of the steps */
static const uint8_t station[VG_MAC_ADDR_LEN] = {0x02, 0x00, 0x5E, 0x10, 0x20, 0x30};
static const uint8_t ucast5[VG_MAC_ADDR_LEN] = {0x02, 0x11, 0x22, 0x33, 0x44, 0x55};
static const uint8_t group[VG_MAC_ADDR_LEN] = {0x01, 0x00, 0x5E, 0x00, 0x00, 0x7B};
static const uint8_t pcp_cls[8] = {1, 0, 0, 1, 1, 0, 1, 1};

static int run_step(int n, uint32_t arg)
{
  uint8_t got[VG_MAC_ADDR_LEN];

  switch (n) {
  case 0: /* initialization with the maximum frame length arg */
    memset(&dev, 0, sizeof dev);
    dev.rd = hook_rd;
    dev.wr = hook_wr;
    return vg_mac_init(&dev, 0u, arg);
  case 1: /* station address, read back by the driver too */
    if (vg_mac_set_addr(&dev, station) != 0) {
      return -100;
    }
    vg_mac_get_addr(&dev, got);
    return memcmp(got, station, sizeof got) == 0 ? 0 : -101;
  case 2:
    return vg_mac_set_ucast(&dev, 5u, ucast5, 1);
  case 3:
    return vg_mac_add_mcast(&dev, group);
  case 4:
    return vg_mac_set_rx_mode(&dev, 1, 0, 1);
  case 5:
    return vg_mac_set_pcp_map(&dev, pcp_cls);
  case 6:
    return vg_mac_set_default_class(&dev, 1u);
  case 7:
    return vg_mac_set_rx_quota(&dev, 1u, arg, 2u);
  case 8:
    vg_mac_irq_enable(&dev, arg);
    return 0;
  case 9:
    return vg_mac_enable(&dev, 1, 1);
  case 10: /* near-end loopback with a wait for block lock */
    return vg_mac_set_loopback(&dev, 1, 1, arg);
  case 11: /* counters: FramesTransmittedOK and FramesReceivedOK of both MAC banks, read
              through the statistics window (index 64 x bank + n) */
  {
    uint64_t tx_e = 0u, tx_p = 0u, rx_e = 0u, rx_p = 0u;
    if (vg_mac_stat_read(&dev, 0u, 0, &tx_e) != 0 || vg_mac_stat_read(&dev, 64u, 0, &tx_p) != 0 ||
        vg_mac_stat_read(&dev, 7u, 0, &rx_e) != 0 || vg_mac_stat_read(&dev, 71u, 0, &rx_p) != 0) {
      return -110;
    }
    return (int)(tx_e + tx_p + rx_e + rx_p);
  }
  case 12: /* lock, then a locked call and an unlock that cannot undo it */
    vg_mac_lock(&dev, 1);
    if (vg_mac_set_addr(&dev, ucast5) != VG_MAC_ELOCKED) {
      return -120;
    }
    vg_mac_lock(&dev, 0);
    return vg_mac_set_default_class(&dev, 0u);
  case 13: /* interrupt causes raised through IRQ_SET, read and cleared by the driver */
    vg_mac_wr(&dev, (uint32_t)offsetof(vg_regs_t, IRQ_SET), arg);
    return (int)vg_mac_irq_ack(&dev);
  case 14: /* the rate the core clock runs at (arg: 0 10G, 1 25G) */
    return vg_mac_set_rate(&dev, (int)arg);
  default:
    return -1;
  }
}

static void *driver_thread(void *p)
{
  int rc;

  (void)p;
  rc = run_step(step_no, step_arg);
  pthread_mutex_lock(&mtx);
  step_rc = rc;
  req_kind = REQ_DONE;
  pthread_cond_broadcast(&cv);
  pthread_mutex_unlock(&mtx);
  return NULL;
}

/* The three calls the test imports (C linkage also when built as C++). */
#ifdef __cplusplus
extern "C" {
#endif

/* Starts step n with argument arg in the driver thread; 0 on success. */
int vg_drv_begin(int n, int arg)
{
  if (thr_running) {
    pthread_join(thr, NULL);
    thr_running = 0;
  }
  pthread_mutex_lock(&mtx);
  req_kind = REQ_NONE;
  step_no = n;
  step_arg = (uint32_t)arg;
  pthread_mutex_unlock(&mtx);
  if (pthread_create(&thr, NULL, driver_thread, NULL) != 0) {
    return -1;
  }
  thr_running = 1;
  return 0;
}

/* The access the driver waits for: REQ_READ or REQ_WRITE with its offset and data,
 * REQ_DONE with the step's return code in data, or REQ_NONE (nothing posted yet; the
 * call waits a moment for the thread before answering). */
int vg_drv_poll(int *addr, int *data)
{
  struct timespec ts;
  int k;

  pthread_mutex_lock(&mtx);
  if (req_kind == REQ_NONE) {
    clock_gettime(CLOCK_REALTIME, &ts);
    ts.tv_nsec += 2000000;
    if (ts.tv_nsec >= 1000000000) {
      ts.tv_sec++;
      ts.tv_nsec -= 1000000000;
    }
    (void)pthread_cond_timedwait(&cv, &mtx, &ts);
  }
  k = req_kind;
  *addr = (int)req_addr;
  *data = (k == REQ_DONE) ? step_rc : (int)req_data;
  pthread_mutex_unlock(&mtx);
  return k;
}

/* Answers the posted access (read data, or 0 for a write). */
void vg_drv_reply(int data)
{
  pthread_mutex_lock(&mtx);
  resp_data = (uint32_t)data;
  req_kind = REQ_NONE;
  resp_ready = 1;
  pthread_cond_broadcast(&cv);
  pthread_mutex_unlock(&mtx);
}

#ifdef __cplusplus
}
#endif
