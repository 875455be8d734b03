/* Volga-MAC driver (see vg_mac_drv.h). Register layout and fields from vg_regs.h, the
 * header that peakrdl-cheader writes from the SystemRDL register map: the struct vg_regs_t
 * gives the offsets, VG_REGS__<REG>__<FIELD>_bm/_bp/_bw/_reset the fields. An array register
 * or register file appears as <NAME>X in the field names. */
#include "vg_mac_drv.h"

#include "vg_regs.h"

/* byte offset of a register, and of entry i of an array of registers */
#define REG(r) ((uint32_t)offsetof(vg_regs_t, r))
#define REG_SIZE(r) ((uint32_t)sizeof(((vg_regs_t *)0)->r))
#define REG_ENTRY_SIZE(r) ((uint32_t)sizeof(((vg_regs_t *)0)->r[0]))
#define REG_AT(r, i) (REG(r) + (uint32_t)(i) * REG_ENTRY_SIZE(r))
#define REG_COUNT(r) (REG_SIZE(r) / REG_ENTRY_SIZE(r))
/* offset of register m of entry i of an array of register files */
#define RF_REG_AT(rf, i, m) (REG_AT(rf, i) + (uint32_t)offsetof(vg_regs__##rf##x_t, m))

/* field mask, field value from a register word, register word from a field value, and the
 * field's reset value in place; f is REG__FIELD */
#define MASK(f) ((uint32_t)VG_REGS__##f##_bm)
#define FIELD_GET(word, f) (((word) & MASK(f)) >> VG_REGS__##f##_bp)
#define FIELD_PUT(value, f) (((uint32_t)(value) << VG_REGS__##f##_bp) & MASK(f))
#define FIELD_RESET(f) FIELD_PUT(VG_REGS__##f##_reset, f)

#define VG_MAC_ID_VALUE ((uint32_t)VG_REGS__ID__ID_reset)
#define VG_MAC_VERSION_MAJOR 1u
#define VG_MAC_MIN_FRAME 64u
#define VG_MAC_MAX_FRAME_LIMIT 16383u
#define VG_MAC_MAX_FRAME_DFLT 1518u
#define VG_MAC_CELLS_MAX ((1u << VG_REGS__RX_QUOTAX__CELLS_bw) - 1u)
/* MAC_CTRL after reset, transmit and receive enables excepted */
#define VG_MAC_CTRL_DEFAULTS                                                                    \
  (FIELD_RESET(MAC_CTRL__FCS_STRIP) | FIELD_RESET(MAC_CTRL__PAD_EN) |                           \
   FIELD_RESET(MAC_CTRL__PROMISC) | FIELD_RESET(MAC_CTRL__BCAST_EN) |                           \
   FIELD_RESET(MAC_CTRL__DELIVER_BAD))

static uint32_t default_rd(const struct vg_mac *m, uint32_t offset)
{
  return *(volatile const uint32_t *)(m->base + offset);
}

static void default_wr(const struct vg_mac *m, uint32_t offset, uint32_t value)
{
  *(volatile uint32_t *)(m->base + offset) = value;
}

uint32_t vg_mac_rd(const struct vg_mac *m, uint32_t offset)
{
  if (m->rd != NULL) {
    return m->rd(m->ctx, offset);
  }
  return default_rd(m, offset);
}

void vg_mac_wr(const struct vg_mac *m, uint32_t offset, uint32_t value)
{
  if (m->wr != NULL) {
    m->wr(m->ctx, offset, value);
  } else {
    default_wr(m, offset, value);
  }
}

static int locked(const struct vg_mac *m)
{
  return (vg_mac_rd(m, REG(CTRL_LOCK)) & MASK(CTRL_LOCK__LOCK)) != 0u;
}

/* read-modify-write of the bits in mask; refused while locked when the register is */
static int update(const struct vg_mac *m, uint32_t offset, uint32_t mask, uint32_t value,
                  int lockable)
{
  uint32_t word;

  if (lockable && locked(m)) {
    return VG_MAC_ELOCKED;
  }
  word = vg_mac_rd(m, offset);
  word = (word & ~mask) | (value & mask);
  vg_mac_wr(m, offset, word);
  return 0;
}

static uint32_t addr_lo(const uint8_t addr[VG_MAC_ADDR_LEN])
{
  return (uint32_t)addr[0] | ((uint32_t)addr[1] << 8) | ((uint32_t)addr[2] << 16) |
         ((uint32_t)addr[3] << 24);
}

static uint32_t addr_hi(const uint8_t addr[VG_MAC_ADDR_LEN])
{
  return (uint32_t)addr[4] | ((uint32_t)addr[5] << 8);
}

int vg_mac_init(struct vg_mac *m, uintptr_t base, uint32_t max_frame_len)
{
  uint32_t cfg;
  uint32_t cfg2;
  uint32_t ver;

  if (m == NULL) {
    return VG_MAC_EINVAL;
  }
  if (max_frame_len == 0u) {
    max_frame_len = VG_MAC_MAX_FRAME_DFLT;
  }
  if (max_frame_len < VG_MAC_MIN_FRAME || max_frame_len > VG_MAC_MAX_FRAME_LIMIT) {
    return VG_MAC_EINVAL;
  }
  m->base = base;
  if (vg_mac_rd(m, REG(ID)) != VG_MAC_ID_VALUE) {
    return VG_MAC_ENODEV;
  }
  ver = vg_mac_rd(m, REG(VERSION));
  if (FIELD_GET(ver, VERSION__MAJOR) != VG_MAC_VERSION_MAJOR) {
    return VG_MAC_ENODEV;
  }
  cfg = vg_mac_rd(m, REG(CONFIG));
  m->num_classes = FIELD_GET(cfg, CONFIG__NUM_CLASSES);
  m->host_bytes = FIELD_GET(cfg, CONFIG__HOST_BYTES);
  m->tx_buf_kb = FIELD_GET(cfg, CONFIG__TX_BUF_KB);
  m->rx_buf_kb = FIELD_GET(cfg, CONFIG__RX_BUF_KB);
  m->num_shapers = FIELD_GET(cfg, CONFIG__NUM_SHAPERS);
  m->rate_25g = (int)FIELD_GET(cfg, CONFIG__RATE_25G);
  cfg2 = vg_mac_rd(m, REG(CONFIG2));
  m->gcl_depth = FIELD_GET(cfg2, CONFIG2__GCL_DEPTH);
  m->cell_bytes = FIELD_GET(cfg2, CONFIG2__CELL_BYTES);
  m->line_25g = (int)FIELD_GET(vg_mac_rd(m, REG(RATE_CTRL)), RATE_CTRL__RATE);

  /* interrupts off and clear before anything can raise one */
  vg_mac_wr(m, REG(IRQ_MASK), 0u);
  vg_mac_wr(m, REG(IRQ_CAUSE), 0xFFFFFFFFu);

  /* the lock is cleared only by a reset of the block: a locked block cannot be set up */
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  /* map defaults with transmit and receive off */
  vg_mac_wr(m, REG(MAC_CTRL), VG_MAC_CTRL_DEFAULTS);
  vg_mac_wr(m, REG(MAX_FRAME_LEN), FIELD_PUT(max_frame_len, MAX_FRAME_LEN__LEN));
  vg_mac_wr(m, REG(TX_IPG), FIELD_RESET(TX_IPG__IPG));
  vg_mac_wr(m, REG(PCS_CTRL), 0u);
  return 0;
}

int vg_mac_enable(const struct vg_mac *m, int tx_en, int rx_en)
{
  uint32_t value = (tx_en ? MASK(MAC_CTRL__TX_EN) : 0u) |
                   (rx_en ? MASK(MAC_CTRL__RX_EN) : 0u);

  return update(m, REG(MAC_CTRL), MASK(MAC_CTRL__TX_EN) | MASK(MAC_CTRL__RX_EN),
                value, 1);
}

int vg_mac_set_addr(const struct vg_mac *m, const uint8_t addr[VG_MAC_ADDR_LEN])
{
  if (addr == NULL) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  vg_mac_wr(m, REG(MAC_ADDR_LO), addr_lo(addr));
  vg_mac_wr(m, REG(MAC_ADDR_HI), addr_hi(addr));
  return 0;
}

void vg_mac_get_addr(const struct vg_mac *m, uint8_t addr[VG_MAC_ADDR_LEN])
{
  uint32_t lo = vg_mac_rd(m, REG(MAC_ADDR_LO));
  uint32_t hi = vg_mac_rd(m, REG(MAC_ADDR_HI));
  uint32_t i;

  for (i = 0u; i < 4u; i++) {
    addr[i] = (uint8_t)(lo >> (8u * i));
  }
  addr[4] = (uint8_t)hi;
  addr[5] = (uint8_t)(hi >> 8);
}

int vg_mac_set_rx_mode(const struct vg_mac *m, int promisc, int bcast_en, int deliver_bad)
{
  uint32_t mask = MASK(MAC_CTRL__PROMISC) | MASK(MAC_CTRL__BCAST_EN) |
                  MASK(MAC_CTRL__DELIVER_BAD);
  uint32_t value = (promisc ? MASK(MAC_CTRL__PROMISC) : 0u) |
                   (bcast_en ? MASK(MAC_CTRL__BCAST_EN) : 0u) |
                   (deliver_bad ? MASK(MAC_CTRL__DELIVER_BAD) : 0u);

  return update(m, REG(MAC_CTRL), mask, value, 1);
}

int vg_mac_set_ucast(const struct vg_mac *m, uint32_t idx, const uint8_t addr[VG_MAC_ADDR_LEN],
                     int valid)
{
  uint32_t hi;

  if (idx >= VG_MAC_UCAST_ENTRIES || (valid && addr == NULL)) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  /* invalidate first, so the filter never matches a half-written address */
  vg_mac_wr(m, RF_REG_AT(RX_UCAST, idx, HI), 0u);
  if (!valid) {
    return 0;
  }
  hi = FIELD_PUT(addr_hi(addr), RX_UCASTX__HI__ADDR) | MASK(RX_UCASTX__HI__VALID);
  vg_mac_wr(m, RF_REG_AT(RX_UCAST, idx, LO), addr_lo(addr));
  vg_mac_wr(m, RF_REG_AT(RX_UCAST, idx, HI), hi);
  return 0;
}

/* CRC-32 as zlib's crc32() (reflected, polynomial 0xEDB88320, init and final XOR all ones) */
static uint32_t crc32_octets(const uint8_t *data, size_t len)
{
  uint32_t crc = 0xFFFFFFFFu;
  size_t i;
  unsigned bit;

  for (i = 0u; i < len; i++) {
    crc ^= data[i];
    for (bit = 0u; bit < 8u; bit++) {
      crc = (crc >> 1) ^ ((crc & 1u) ? 0xEDB88320u : 0u);
    }
  }
  return ~crc;
}

uint32_t vg_mac_mcast_bin(const uint8_t addr[VG_MAC_ADDR_LEN])
{
  return crc32_octets(addr, VG_MAC_ADDR_LEN) & (VG_MAC_MCAST_BINS - 1u);
}

int vg_mac_add_mcast(const struct vg_mac *m, const uint8_t addr[VG_MAC_ADDR_LEN])
{
  uint32_t bin;

  if (addr == NULL) {
    return VG_MAC_EINVAL;
  }
  bin = vg_mac_mcast_bin(addr);
  return update(m, REG_AT(RX_MCAST_HASH, bin / 32u), 1u << (bin % 32u), 0xFFFFFFFFu, 1);
}

int vg_mac_set_mcast_table(const struct vg_mac *m, const uint32_t bins[VG_MAC_MCAST_BINS / 32u])
{
  uint32_t w;

  if (bins == NULL) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  for (w = 0u; w < REG_COUNT(RX_MCAST_HASH); w++) {
    vg_mac_wr(m, REG_AT(RX_MCAST_HASH, w), bins[w]);
  }
  return 0;
}

int vg_mac_set_default_class(const struct vg_mac *m, uint32_t cls)
{
  if (cls >= m->num_classes) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  vg_mac_wr(m, REG(RX_DEFAULT_CLASS), FIELD_PUT(cls, RX_DEFAULT_CLASS__CLASS));
  return 0;
}

/* packed 3-bit class per priority; refused for a class at or above the configuration's */
static int class_map_word(const struct vg_mac *m, const uint8_t cls[8], uint32_t *map)
{
  uint32_t p;

  if (cls == NULL) {
    return VG_MAC_EINVAL;
  }
  *map = 0u;
  for (p = 0u; p < 8u; p++) {
    if (cls[p] >= m->num_classes) {
      return VG_MAC_EINVAL;
    }
    *map |= (uint32_t)cls[p] << (3u * p);
  }
  return 0;
}

int vg_mac_set_pcp_map(const struct vg_mac *m, const uint8_t cls[8])
{
  uint32_t map;
  const int rc = class_map_word(m, cls, &map);

  if (rc != 0) {
    return rc;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  vg_mac_wr(m, REG(RX_PCP_MAP), FIELD_PUT(map, RX_PCP_MAP__MAP));
  return 0;
}

int vg_mac_set_rx_quota(const struct vg_mac *m, uint32_t cls, uint32_t quota, uint32_t reserve)
{
  if (cls >= m->num_classes || quota > VG_MAC_CELLS_MAX || reserve > quota) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG_AT(RX_QUOTA, cls), FIELD_PUT(quota, RX_QUOTAX__CELLS));
  vg_mac_wr(m, REG_AT(RX_RESERVE, cls), FIELD_PUT(reserve, RX_RESERVEX__CELLS));
  return 0;
}

void vg_mac_lock(const struct vg_mac *m, int lock)
{
  vg_mac_wr(m, REG(CTRL_LOCK), lock ? MASK(CTRL_LOCK__LOCK) : 0u);
}

int vg_mac_set_loopback(const struct vg_mac *m, int on, int wait_lock, uint32_t max_polls)
{
  uint32_t sts;
  uint32_t n;
  int rc;

  rc = update(m, REG(PCS_CTRL), MASK(PCS_CTRL__LOOPBACK),
              on ? MASK(PCS_CTRL__LOOPBACK) : 0u, 1);
  if (rc != 0 || !wait_lock) {
    return rc;
  }
  for (n = 0u; n < max_polls; n++) {
    sts = vg_mac_rd(m, REG(PCS_STATUS));
    if ((sts & MASK(PCS_STATUS__BLOCK_LOCK)) && !(sts & MASK(PCS_STATUS__HI_BER))) {
      return 0;
    }
  }
  return VG_MAC_ETIMEOUT;
}

void vg_mac_irq_enable(const struct vg_mac *m, uint32_t mask)
{
  vg_mac_wr(m, REG(IRQ_MASK), FIELD_PUT(mask, IRQ_MASK__MASK));
}

uint32_t vg_mac_irq_ack(const struct vg_mac *m)
{
  uint32_t cause = vg_mac_rd(m, REG(IRQ_CAUSE));

  /* clear only what was read: a cause raised after the read stays pending */
  vg_mac_wr(m, REG(IRQ_CAUSE), cause);
  return cause;
}

int vg_mac_stat_read(const struct vg_mac *m, uint32_t idx, int from_snap, uint64_t *value)
{
  uint32_t ctrl;
  uint32_t lo;
  uint32_t hi;

  if (idx > 255u) {
    return VG_MAC_EINVAL;
  }
  ctrl = vg_mac_rd(m, REG(STAT_CTRL));
  ctrl = from_snap ? (ctrl | MASK(STAT_CTRL__FROM_SNAP)) : (ctrl & ~MASK(STAT_CTRL__FROM_SNAP));
  vg_mac_wr(m, REG(STAT_CTRL), ctrl);
  vg_mac_wr(m, REG(STAT_INDEX), idx);
  /* the low word's read performs the counter read and latches the high word */
  lo = vg_mac_rd(m, REG(STAT_DATA_LO));
  hi = vg_mac_rd(m, REG(STAT_DATA_HI));
  *value = ((uint64_t)hi << 32) | lo;
  return 0;
}

void vg_mac_stat_set_cor(const struct vg_mac *m, uint32_t banks)
{
  uint32_t ctrl = vg_mac_rd(m, REG(STAT_CTRL)) & ~MASK(STAT_CTRL__COR);

  ctrl |= (banks << VG_REGS__STAT_CTRL__COR_bp) & MASK(STAT_CTRL__COR);
  vg_mac_wr(m, REG(STAT_CTRL), ctrl);
}

/* Writes one STAT_CMD bit and polls the STAT_STATUS bit it sets. */
static int vg_mac_stat_cmd(const struct vg_mac *m, uint32_t cmd, uint32_t busy,
                           uint32_t max_polls)
{
  uint32_t i;

  vg_mac_wr(m, REG(STAT_CMD), cmd);
  if (max_polls == 0u) {
    return 0;
  }
  for (i = 0; i < max_polls; i++) {
    if ((vg_mac_rd(m, REG(STAT_STATUS)) & busy) == 0u) {
      return 0;
    }
  }
  return VG_MAC_ETIMEOUT;
}

int vg_mac_stat_snapshot(const struct vg_mac *m, uint32_t max_polls)
{
  return vg_mac_stat_cmd(m, MASK(STAT_CMD__SNAPSHOT), MASK(STAT_STATUS__SNAP_BUSY), max_polls);
}

int vg_mac_stat_clear(const struct vg_mac *m, uint32_t max_polls)
{
  return vg_mac_stat_cmd(m, MASK(STAT_CMD__CLEAR), MASK(STAT_STATUS__CLEAR_BUSY), max_polls);
}

int vg_mac_queue_status(const struct vg_mac *m, uint32_t cls, uint32_t *tx_frames,
                        uint32_t *rx_bytes)
{
  if (cls >= m->num_classes) {
    return VG_MAC_EINVAL;
  }
  if (tx_frames != NULL) {
    *tx_frames = FIELD_GET(vg_mac_rd(m, REG_AT(TXQ_FRAMES, cls)), TXQ_FRAMESX__FRAMES);
  }
  if (rx_bytes != NULL) {
    *rx_bytes = FIELD_GET(vg_mac_rd(m, REG_AT(RX_QBYTES, cls)), RX_QBYTESX__BYTES);
  }
  return 0;
}

int vg_mac_tas_program(const struct vg_mac *m, uint32_t gcl_depth,
                       const struct vg_mac_tas_sched *s)
{
  uint32_t i;
  uint32_t cycle = s->cycle_time;
  if (s->num_entries == 0u || s->num_entries > gcl_depth || gcl_depth > REG_COUNT(TAS_GCL) ||
      s->base_ns > 999999999u || s->base_sec >= (1ull << 48)) {
    return VG_MAC_EINVAL;
  }
  if (vg_mac_rd(m, REG(TAS_STATUS)) & MASK(TAS_STATUS__CONFIG_PENDING)) {
    return VG_MAC_EINVAL;
  }
  if (s->max_sdu != NULL && locked(m)) {
    return VG_MAC_ELOCKED;
  }
  if (cycle == 0u) {
    for (i = 0u; i < s->num_entries; i++) {
      cycle += s->entries[i].interval;
    }
  }
  if (cycle == 0u || cycle > 999999999u || s->cycle_ext > 999999999u) {
    return VG_MAC_EINVAL;
  }
  for (i = 0u; i < s->num_entries; i++) {
    const struct vg_mac_tas_entry *e = &s->entries[i];
    if (e->op > VG_MAC_TAS_RELEASE || e->interval == 0u || e->interval > 999999999u ||
        (e->gates >> m->num_classes) != 0u) {
      return VG_MAC_EINVAL;
    }
    vg_mac_wr(m, RF_REG_AT(TAS_GCL, i, GATES),
              FIELD_PUT(e->gates, TAS_GCLX__GATES__GATES) | FIELD_PUT(e->op, TAS_GCLX__GATES__OP));
    vg_mac_wr(m, RF_REG_AT(TAS_GCL, i, TIME), FIELD_PUT(e->interval, TAS_GCLX__TIME__NS));
  }
  if (s->max_sdu != NULL) {
    for (i = 0u; i < m->num_classes; i++) {
      vg_mac_wr(m, REG_AT(TXQ_MAX_SDU, i), FIELD_PUT(s->max_sdu[i], TXQ_MAX_SDUX__BYTES));
    }
  }
  vg_mac_wr(m, REG(TAS_BASE_NS), FIELD_PUT(s->base_ns, TAS_BASE_NS__NS));
  vg_mac_wr(m, REG(TAS_BASE_SEC_LO), (uint32_t)s->base_sec);
  vg_mac_wr(m, REG(TAS_BASE_SEC_HI),
            FIELD_PUT((uint32_t)(s->base_sec >> 32), TAS_BASE_SEC_HI__SEC));
  vg_mac_wr(m, REG(TAS_CYCLE_TIME), FIELD_PUT(cycle, TAS_CYCLE_TIME__NS));
  vg_mac_wr(m, REG(TAS_CYCLE_EXT), FIELD_PUT(s->cycle_ext, TAS_CYCLE_EXT__NS));
  vg_mac_wr(m, REG(TAS_LIST_LEN), FIELD_PUT(s->num_entries, TAS_LIST_LEN__LEN));
  /* enable and admin view only: the line rate (LINE_25G, its override) is left as it is */
  (void)update(m, REG(TAS_CTRL), MASK(TAS_CTRL__ENABLE) | MASK(TAS_CTRL__OPER_VIEW),
               MASK(TAS_CTRL__ENABLE), 0);
  vg_mac_wr(m, REG(TAS_CMD), MASK(TAS_CMD__CONFIG_CHANGE));
  return 0;
}

void vg_mac_tas_disable(const struct vg_mac *m)
{
  (void)update(m, REG(TAS_CTRL), MASK(TAS_CTRL__ENABLE) | MASK(TAS_CTRL__OPER_VIEW), 0u, 0);
}

int vg_mac_cbs_set(const struct vg_mac *m, uint32_t sh, uint32_t cls, int enable,
                   int32_t idleslope, int32_t sendslope, int32_t hicredit, int32_t locredit)
{
  uint32_t map;
  const uint32_t w = VG_REGS__CBS_MAP__CLASS1_bp - VG_REGS__CBS_MAP__CLASS0_bp;
  if (sh >= m->num_shapers || cls >= m->num_classes || idleslope < 0 || hicredit < 0 ||
      locredit > 0) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, RF_REG_AT(CBS, sh, IDLE_SLOPE), (uint32_t)idleslope);
  vg_mac_wr(m, RF_REG_AT(CBS, sh, SEND_SLOPE), (uint32_t)sendslope);
  vg_mac_wr(m, RF_REG_AT(CBS, sh, HI_CREDIT), (uint32_t)hicredit);
  vg_mac_wr(m, RF_REG_AT(CBS, sh, LO_CREDIT), (uint32_t)locredit);
  map = vg_mac_rd(m, REG(CBS_MAP));
  map &= ~((MASK(CBS_MAP__CLASS0) | MASK(CBS_MAP__EN0)) << (w * sh));
  map |= (FIELD_PUT(cls, CBS_MAP__CLASS0) | (enable ? MASK(CBS_MAP__EN0) : 0u)) << (w * sh);
  vg_mac_wr(m, REG(CBS_MAP), map);
  return 0;
}

/* ---- rate, queue manager, MAC merge and PTP clock ---- */

/* Nominal PTP increment per core cycle in ns as 8.32 fixed point: 2.56 ns and 6.4 ns (the
 * block uses the same values while PTP_INCR_NS.OVR is 0; the driver needs them for a trim). */
#define VG_MAC_PTP_INCR_25G 0x28F5C28F6ull
#define VG_MAC_PTP_INCR_10G 0x666666666ull
#define VG_MAC_PTP_FRAC_BITS 32u
/* Linux scaled_ppm: parts per million times 2^16; the trim accepted is +-500 ppm. */
#define VG_MAC_SCALED_PPM_DIV 65536000000ll
/* The exact core period in 2^-32 ns per scaled-ppm unit of (2^16 * 10^6 + scaled_ppm):
 * 2.56 ns * 2^32 / (2^16 * 10^6) = 65536 / 390625 and 6.4 ns * 2^32 / (2^16 * 10^6) =
 * 32768 / 78125, reduced so that the product stays below 2^63. */
#define VG_MAC_PTP_PER_NUM_25G 65536ll
#define VG_MAC_PTP_PER_DEN_25G 390625ll
#define VG_MAC_PTP_PER_NUM_10G 32768ll
#define VG_MAC_PTP_PER_DEN_10G 78125ll
#define VG_MAC_SCALED_PPM_MAX (500l * 65536l)
#define VG_MAC_PTP_ADJ_MAX 2147483647ll
#define VG_MAC_NS_PER_SEC 1000000000ll
#define VG_MAC_MM_VERIFY_MS_MAX 128u
#define VG_MAC_MM_FRAG_STEP 64u /* addFragSize n: (1 + n) * 64 octets with the mCRC */
#define VG_MAC_MM_FRAG_MIN 60u
#define VG_MAC_MM_FRAG_MAX 252u
#define VG_MAC_CT_START_MAX 15u

static uint64_t ptp_nominal(const struct vg_mac *m)
{
  return m->line_25g ? VG_MAC_PTP_INCR_25G : VG_MAC_PTP_INCR_10G;
}

/* An increment override (PTP_INCR_NS.OVR = 1) of incr, or with ovr = 0 the nominal
 * increment of RATE_CTRL.RATE. PTP_INCR_NS is staged; the PTP_INCR_FRAC write applies both
 * words and the override bit at once. */
static void ptp_write_incr(const struct vg_mac *m, uint64_t incr, int ovr)
{
  vg_mac_wr(m, REG(PTP_INCR_NS), FIELD_PUT((uint32_t)(incr >> VG_MAC_PTP_FRAC_BITS),
                                           PTP_INCR_NS__NS) |
                                     (ovr ? MASK(PTP_INCR_NS__OVR) : 0u));
  vg_mac_wr(m, REG(PTP_INCR_FRAC), (uint32_t)incr);
}

int vg_mac_set_rate(struct vg_mac *m, int line_25g)
{
  if (line_25g && !m->rate_25g) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  m->line_25g = line_25g ? 1 : 0;
  /* one field: BER timer, millisecond cycles, line rate and PTP increment follow it unless
   * overridden; on a 10G-only configuration RATE_CTRL is read-only 0 */
  if (m->rate_25g) {
    vg_mac_wr(m, REG(RATE_CTRL), line_25g ? MASK(RATE_CTRL__RATE) : 0u);
  }
  return 0;
}

int vg_mac_txq_set_class(const struct vg_mac *m, uint32_t cls, int cut_through,
                         uint32_t max_sdu, uint32_t quota, uint32_t reserve, int discard)
{
  const uint32_t bit = 1u << cls;
  if (cls >= m->num_classes || max_sdu > VG_MAC_MAX_FRAME_LIMIT || quota > VG_MAC_CELLS_MAX ||
      reserve > quota) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  vg_mac_wr(m, REG_AT(TXQ_MAX_SDU, cls), FIELD_PUT(max_sdu, TXQ_MAX_SDUX__BYTES));
  vg_mac_wr(m, REG_AT(TXQ_QUOTA, cls), FIELD_PUT(quota, TXQ_QUOTAX__CELLS));
  vg_mac_wr(m, REG_AT(TXQ_RESERVE, cls), FIELD_PUT(reserve, TXQ_RESERVEX__CELLS));
  (void)update(m, REG(TXQ_ADMIT_DROP), bit, discard ? bit : 0u, 0);
  (void)update(m, REG(TXQ_CT_EN), bit, cut_through ? bit : 0u, 0);
  return 0;
}

int vg_mac_txq_set_ct_start(const struct vg_mac *m, uint32_t words)
{
  if (words < 1u || words > VG_MAC_CT_START_MAX) {
    return VG_MAC_EINVAL;
  }
  if (locked(m)) {
    return VG_MAC_ELOCKED;
  }
  vg_mac_wr(m, REG(TXQ_CT_START), FIELD_PUT(words, TXQ_CT_START__WORDS));
  return 0;
}

uint32_t vg_mac_txq_class_room(const struct vg_mac *m)
{
  return FIELD_GET(vg_mac_rd(m, REG(TXQ_CLASS_ROOM)), TXQ_CLASS_ROOM__MAP);
}

int vg_mac_mm_set(const struct vg_mac *m, const struct vg_mac_mm_cfg *c)
{
  uint32_t add_frag;
  uint32_t mask;
  uint32_t value;
  const uint32_t f = c->tx_min_frag_size;
  if (f < VG_MAC_MM_FRAG_MIN || f > VG_MAC_MM_FRAG_MAX || (f + 4u) % VG_MAC_MM_FRAG_STEP != 0u ||
      c->verify_time_ms < 1u || c->verify_time_ms > VG_MAC_MM_VERIFY_MS_MAX) {
    return VG_MAC_EINVAL;
  }
  add_frag = (f + 4u) / VG_MAC_MM_FRAG_STEP - 1u;
  vg_mac_wr(m, REG(MM_VERIFY_TIME), FIELD_PUT(c->verify_time_ms, MM_VERIFY_TIME__TIME));
  mask = MASK(MM_CTRL__PMAC_EN) | MASK(MM_CTRL__TX_EN) | MASK(MM_CTRL__VERIFY_EN) |
         MASK(MM_CTRL__ADD_FRAG);
  value = (c->pmac_enabled ? MASK(MM_CTRL__PMAC_EN) : 0u) |
          (c->tx_enabled ? MASK(MM_CTRL__TX_EN) : 0u) |
          (c->verify_enabled ? MASK(MM_CTRL__VERIFY_EN) : 0u) |
          FIELD_PUT(add_frag, MM_CTRL__ADD_FRAG);
  return update(m, REG(MM_CTRL), mask, value, 0);
}

void vg_mac_mm_get(const struct vg_mac *m, struct vg_mac_mm_state *s)
{
  const uint32_t st = vg_mac_rd(m, REG(MM_STATUS));
  s->verify_status = FIELD_GET(st, MM_STATUS__VERIFY_STATUS);
  s->tx_active = (int)FIELD_GET(st, MM_STATUS__TX_ACTIVE);
  s->hold_advance_ns = FIELD_GET(vg_mac_rd(m, REG(MM_HOLD_ADVANCE)), MM_HOLD_ADVANCE__NS);
  s->release_advance_ns =
      FIELD_GET(vg_mac_rd(m, REG(MM_RELEASE_ADVANCE)), MM_RELEASE_ADVANCE__NS);
}

void vg_mac_mm_hold(const struct vg_mac *m, int hold)
{
  (void)update(m, REG(MM_CTRL), MASK(MM_CTRL__HOLD), hold ? MASK(MM_CTRL__HOLD) : 0u, 0);
}

void vg_mac_ptp_enable(const struct vg_mac *m, int on)
{
  if (on) {
    ptp_write_incr(m, 0u, 0);
  }
  (void)update(m, REG(PTP_CTRL), MASK(PTP_CTRL__EN), on ? MASK(PTP_CTRL__EN) : 0u, 0);
}

void vg_mac_ptp_gettime(const struct vg_mac *m, uint64_t *sec, uint32_t *ns)
{
  /* the PTP_TIME_NS read latches the seconds of the same cycle */
  const uint32_t n = FIELD_GET(vg_mac_rd(m, REG(PTP_TIME_NS)), PTP_TIME_NS__NS);
  const uint32_t lo = vg_mac_rd(m, REG(PTP_TIME_SEC_LO));
  const uint32_t hi = FIELD_GET(vg_mac_rd(m, REG(PTP_TIME_SEC_HI)), PTP_TIME_SEC_HI__SEC);
  *sec = ((uint64_t)hi << 32) | lo;
  *ns = n;
}

int vg_mac_ptp_settime(const struct vg_mac *m, uint64_t sec, uint32_t ns)
{
  if (ns >= (uint32_t)VG_MAC_NS_PER_SEC || (sec >> 48) != 0u) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG(PTP_TIME_NS), FIELD_PUT(ns, PTP_TIME_NS__NS));
  vg_mac_wr(m, REG(PTP_TIME_SEC_LO), (uint32_t)sec);
  vg_mac_wr(m, REG(PTP_TIME_SEC_HI), FIELD_PUT((uint32_t)(sec >> 32), PTP_TIME_SEC_HI__SEC));
  vg_mac_wr(m, REG(PTP_CMD), MASK(PTP_CMD__SET));
  return 0;
}

int vg_mac_ptp_adjtime(const struct vg_mac *m, int64_t delta)
{
  uint64_t sec;
  uint32_t ns;
  int64_t t;
  if (delta >= -VG_MAC_PTP_ADJ_MAX - 1 && delta <= VG_MAC_PTP_ADJ_MAX) {
    vg_mac_wr(m, REG(PTP_ADJ_NS), (uint32_t)(int32_t)delta);
    return 0;
  }
  vg_mac_ptp_gettime(m, &sec, &ns);
  t = (int64_t)sec * VG_MAC_NS_PER_SEC + (int64_t)ns + delta;
  if (t < 0) {
    return VG_MAC_EINVAL;
  }
  return vg_mac_ptp_settime(m, (uint64_t)(t / VG_MAC_NS_PER_SEC),
                            (uint32_t)(t % VG_MAC_NS_PER_SEC));
}

void vg_mac_ptp_tstamp_mode(const struct vg_mac *m, int rx_all, int onestep)
{
  const uint32_t mask = MASK(PTP_CTRL__RX_EN) | MASK(PTP_CTRL__ONESTEP_EN);
  uint32_t v = 0u;
  if (rx_all) {
    v |= MASK(PTP_CTRL__RX_EN);
  }
  if (onestep) {
    v |= MASK(PTP_CTRL__ONESTEP_EN);
  }
  (void)update(m, REG(PTP_CTRL), mask, v, 0);
}

int vg_mac_ptp_set_latency(const struct vg_mac *m, uint32_t egress_ns, uint32_t ingress_ns)
{
  if (egress_ns > MASK(PTP_EGRESS_LAT__NS) || ingress_ns > MASK(PTP_INGRESS_LAT__NS)) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG(PTP_EGRESS_LAT), FIELD_PUT(egress_ns, PTP_EGRESS_LAT__NS));
  vg_mac_wr(m, REG(PTP_INGRESS_LAT), FIELD_PUT(ingress_ns, PTP_INGRESS_LAT__NS));
  return 0;
}

int vg_mac_ptp_pps(const struct vg_mac *m, int on, uint32_t width_cycles, int32_t offset_ns)
{
  if (width_cycles > MASK(PTP_PPS_WIDTH__CYCLES) || offset_ns <= -1000000000 ||
      offset_ns >= 1000000000) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG(PTP_PPS_WIDTH), FIELD_PUT(width_cycles, PTP_PPS_WIDTH__CYCLES));
  vg_mac_wr(m, REG(PTP_PPS_OFFSET), (uint32_t)offset_ns);
  (void)update(m, REG(PTP_CTRL), MASK(PTP_CTRL__PPS_EN), on ? MASK(PTP_CTRL__PPS_EN) : 0u, 0);
  return 0;
}

int vg_mac_ptp_perout(const struct vg_mac *m, int on, uint64_t start_sec, uint32_t start_ns,
                      uint32_t period_ns, uint32_t width_cycles)
{
  /* the unit rebuilds the next edge from the nanoseconds alone: the period divides 1 s */
  const uint64_t min_ns = (32u * ptp_nominal(m) + ((1ull << VG_MAC_PTP_FRAC_BITS) - 1u)) >>
                          VG_MAC_PTP_FRAC_BITS;
  /* the start and period change only while the output is off */
  (void)update(m, REG(PTP_CTRL), MASK(PTP_CTRL__PER_EN), 0u, 0);
  if (!on) {
    return 0;
  }
  if (period_ns < min_ns || period_ns > 1000000000u || 1000000000u % period_ns != 0u ||
      start_ns >= 1000000000u || start_sec > 0xFFFFFFFFull ||
      width_cycles > MASK(PTP_PPS_WIDTH__CYCLES)) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG(PTP_PER_START_SEC), (uint32_t)start_sec);
  vg_mac_wr(m, REG(PTP_PER_START_NS), FIELD_PUT(start_ns, PTP_PER_START_NS__NS));
  vg_mac_wr(m, REG(PTP_PER_PERIOD_NS), FIELD_PUT(period_ns, PTP_PER_PERIOD_NS__NS));
  vg_mac_wr(m, REG(PTP_PPS_WIDTH), FIELD_PUT(width_cycles, PTP_PPS_WIDTH__CYCLES));
  (void)update(m, REG(PTP_CTRL), MASK(PTP_CTRL__PER_EN), MASK(PTP_CTRL__PER_EN), 0);
  return 0;
}

int vg_mac_ptp_adjfine(const struct vg_mac *m, long scaled_ppm)
{
  const int64_t num = m->line_25g ? VG_MAC_PTP_PER_NUM_25G : VG_MAC_PTP_PER_NUM_10G;
  const int64_t den = m->line_25g ? VG_MAC_PTP_PER_DEN_25G : VG_MAC_PTP_PER_DEN_10G;
  int64_t incr;
  if (scaled_ppm > VG_MAC_SCALED_PPM_MAX || scaled_ppm < -VG_MAC_SCALED_PPM_MAX) {
    return VG_MAC_EINVAL;
  }
  if (scaled_ppm == 0) {
    /* no trim: the block's nominal increment of the running rate */
    ptp_write_incr(m, 0u, 0);
    return 0;
  }
  /* incr = nominal * (1 + scaled_ppm / (2^16 * 10^6)) with the exact period (2.56 or
   * 6.4 ns, not the rounded fixed-point nominal), rounded to the nearest fraction step;
   * the factor is positive within the limit, and den is odd, so no exact half occurs */
  incr = num * (VG_MAC_SCALED_PPM_DIV + (int64_t)scaled_ppm);
  incr = (incr + den / 2) / den;
  ptp_write_incr(m, (uint64_t)incr, 1);
  return 0;
}

int vg_mac_set_pause(const struct vg_mac *m, int rx, int tx)
{
  const uint32_t pfc_on = FIELD_GET(vg_mac_rd(m, REG(FC_CTRL)), FC_CTRL__TX_MODE);
  uint32_t mask = MASK(FC_CTRL__RX_PAUSE_EN) | MASK(FC_CTRL__TX_EN) | MASK(FC_CTRL__TX_MODE) |
                  MASK(FC_CTRL__RX_PFC_EN);
  const uint32_t value = (rx ? MASK(FC_CTRL__RX_PAUSE_EN) : 0u) |
                         (tx ? MASK(FC_CTRL__TX_EN) : 0u);

  if (!rx && !tx && pfc_on) {
    /* pause off while PFC is in use: the PFC settings stay */
    mask = MASK(FC_CTRL__RX_PAUSE_EN);
  }
  return update(m, REG(FC_CTRL), mask, value, 0);
}

int vg_mac_set_pfc(const struct vg_mac *m, uint8_t pfc_en)
{
  const uint32_t mask = MASK(FC_CTRL__RX_PAUSE_EN) | MASK(FC_CTRL__TX_EN) |
                        MASK(FC_CTRL__TX_MODE) | MASK(FC_CTRL__RX_PFC_EN);
  uint32_t value = FIELD_PUT(pfc_en, FC_CTRL__RX_PFC_EN);

  if (pfc_en != 0u) {
    value |= MASK(FC_CTRL__TX_EN) | MASK(FC_CTRL__TX_MODE);
  } else if (!FIELD_GET(vg_mac_rd(m, REG(FC_CTRL)), FC_CTRL__TX_MODE)) {
    /* PFC off while PAUSE is in use: the PAUSE settings stay */
    return update(m, REG(FC_CTRL), MASK(FC_CTRL__RX_PFC_EN), 0u, 0);
  }
  return update(m, REG(FC_CTRL), mask, value, 0);
}

int vg_mac_fc_set_thresholds(const struct vg_mac *m, uint32_t cls, uint32_t xoff_cells,
                             uint32_t xon_cells)
{
  if (cls >= m->num_classes || xoff_cells > VG_MAC_CELLS_MAX ||
      (xoff_cells != 0u && xon_cells >= xoff_cells)) {
    return VG_MAC_EINVAL;
  }
  /* XOFF 0 first, so that no state between the two writes has XON at or above XOFF */
  vg_mac_wr(m, REG_AT(FC_XOFF, cls), 0u);
  vg_mac_wr(m, REG_AT(FC_XON, cls), FIELD_PUT(xon_cells, FC_XONX__CELLS));
  vg_mac_wr(m, REG_AT(FC_XOFF, cls), FIELD_PUT(xoff_cells, FC_XOFFX__CELLS));
  return 0;
}

int vg_mac_fc_set_quanta(const struct vg_mac *m, uint32_t prio, uint32_t quanta)
{
  if (prio >= REG_COUNT(FC_QUANTA) || quanta > MASK(FC_QUANTAX__QUANTA)) {
    return VG_MAC_EINVAL;
  }
  vg_mac_wr(m, REG_AT(FC_QUANTA, prio), FIELD_PUT(quanta, FC_QUANTAX__QUANTA));
  return 0;
}

void vg_mac_fc_set_refresh(const struct vg_mac *m, uint32_t quanta)
{
  if (quanta > MASK(FC_REFRESH__QUANTA)) {
    quanta = MASK(FC_REFRESH__QUANTA);
  }
  vg_mac_wr(m, REG(FC_REFRESH), FIELD_PUT(quanta, FC_REFRESH__QUANTA));
}

int vg_mac_fc_set_prio_class(const struct vg_mac *m, const uint8_t cls[8])
{
  uint32_t map;
  const int rc = class_map_word(m, cls, &map);

  if (rc == 0) {
    vg_mac_wr(m, REG(FC_PRIO_CLASS), map);
  }
  return rc;
}

void vg_mac_fc_deliver(const struct vg_mac *m, int on)
{
  (void)update(m, REG(FC_CTRL), MASK(FC_CTRL__CTRL_DELIVER), on ? MASK(FC_CTRL__CTRL_DELIVER) : 0u,
               0);
}

void vg_mac_fc_send(const struct vg_mac *m, uint8_t vector)
{
  vg_mac_wr(m, REG(FC_CMD), MASK(FC_CMD__SEND) | FIELD_PUT(vector, FC_CMD__VECTOR));
}

void vg_mac_fc_status(const struct vg_mac *m, uint8_t *rx_paused, uint8_t *tx_xoff)
{
  const uint32_t st = vg_mac_rd(m, REG(FC_STATUS));
  *rx_paused = (uint8_t)FIELD_GET(st, FC_STATUS__RX_PAUSED);
  *tx_xoff = (uint8_t)FIELD_GET(st, FC_STATUS__TX_XOFF);
}

int vg_mac_set_len_check_drop(const struct vg_mac *m, int drop)
{
  return update(m, REG(MAC_CTRL), MASK(MAC_CTRL__LEN_CHK_DROP),
                drop ? MASK(MAC_CTRL__LEN_CHK_DROP) : 0u, 1);
}
