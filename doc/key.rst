Flow key and direction merge (mly_key)
======================================

mly_key takes the descriptors of both parsers and the internal commands, and turns them into one
stream of keyed descriptors (``kdesc_t``), one per cycle. For every packet it forms the canonical
flow key, the direction bit and two keyed 32-bit hashes, H1 and H2. Both directions of a connection
produce the same key, so every hash of it is symmetric.

Each parser input first enters its own two-entry queue. The unit is then a single pipeline of 11
stages. The merge of the two queue heads and the commands and the canonical key are computed in
front of the first stage, and the hashes take the remaining ten. All stages advance together
whenever the last stage is empty or its descriptor is accepted, so a stalled output holds the whole
pipeline, the input queues fill, and the parsers see ``ready`` low.

The descriptors do not travel down a delay line beside the hashes. Each one is written into a
16-entry ring (``mly_ram_1r1w``) when it enters, and every advance reads the entry written ten
advances earlier, which is the descriptor of the last stage. A packet and a command share one body
field in the ring, because an entry is never both. The read data holds while the pipeline is
stalled, so the output stays stable as the handshake requires. An entry is 948 bits wide, and the
ring asks the wrapper for the smallest area (``LEAST_AREA``), which gives 21 register files of 32 by
46 bits instead of 15 of 64 by 64 at about twice the area.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``i_cfg``
     - in
     - ``h1_key`` and ``h2_key`` are used
   * - ``i_desc_valid[1:0]``, ``o_desc_ready[1:0]``, ``i_desc[1:0]``
     - in
     - parser descriptors (``pdesc_t``), index 0 and 1 are the two directions
   * - ``i_cmd_valid``, ``o_cmd_ready``, ``i_cmd``
     - in
     - internal commands (``icmd_t``) with a canonical ``key``
   * - ``o_kdesc_valid``, ``i_kdesc_ready``, ``o_kdesc``
     - out
     - keyed descriptors (``kdesc_t``) toward mly_embr
   * - ``o_cnt_inc``
     - out
     - ``CNT_RX_PROTO`` for a descriptor without parser error whose protocol is neither TCP nor UDP

Merge
-----

When both input queues hold a descriptor, the head with the older ``arrival`` stamp goes first. Each
parser stamps its descriptors with its own 16-bit cycle count, and both counts start together at
reset, so the stamps order the frames by their last beats even after the inputs were held off for a
long time. The difference of the two stamps is taken modulo 2^16, which is exact while neither
descriptor has waited 32,768 cycles. On equal stamps the inputs alternate through ``mly_rr_arb``, whose
pointer moves only on such ties and on single waiting inputs. A single waiting input is taken in
every cycle that no command takes. For example, a frame whose last beat reached rx1 at cycle 100 goes
ahead of one that reached rx0 at cycle 110, even if both descriptors wait behind a stalled half-open
table until cycle 16,000. A command is
taken in any cycle in which no parser descriptor waits. While a command waits behind packets, we
count the packets taken past it, and after three of them the next descriptor to enter the pipeline
is the command. So a waiting command is served in at least one of every four entries. Each input
keeps its own order, and exactly one descriptor enters the pipeline per cycle in which the pipeline
advances.

``o_desc_ready`` is high while the input's queue has room, so it comes from a register. A ready
that followed the merge would run from the arrival stamps through the age compare back to the
parsers, and that path does not fit into a cycle once the parsers' own logic on both ends is
counted. Both
inputs can be taken in the same cycle. ``o_cmd_ready`` depends on ``i_kdesc_ready`` in the same
cycle, which mly_embr drives from its own registers, so that path is short. No ready is asserted
while ``i_rst_n`` is low, and a descriptor offered in the first cycle after reset is taken in that
cycle.

Canonical key
-------------

The key (``flow_key_t``) is formed as follows:

* An IPv4 address is placed in the low 32 bits of its 128-bit field and the upper 96 bits are zero,
  whatever the parser left there.
* The endpoints (address, port) are ordered by address, and by port when the addresses are equal.
  The lower endpoint goes to ``addr_lo`` and ``port_lo``.
* ``dir`` is 1 when the sender is the higher endpoint. When both endpoints are equal, ``dir`` is 0.
* ``ipv6``, ``proto`` and ``vid`` (the outer VLAN ID) are copied from the descriptor.

For example, a segment from 10.0.0.9 port 80 to 10.0.0.2 port 5000 gets ``addr_lo`` 10.0.0.2,
``port_lo`` 5000, ``addr_hi`` 10.0.0.9, ``port_hi`` 80 and ``dir`` 1. Its reply gets the same key
with ``dir`` 0.

A descriptor whose ``err`` is not ``PERR_NONE``, or whose protocol is neither TCP nor UDP, leaves
with ``kind = KIND_EXC`` and ``no_lookup = 1``. It still gets its key and hashes. A command leaves
with ``kind = KIND_CMD``, ``key`` equal to ``cmd.key``, ``dir`` 0 and its hashes computed from that
key. ``pkt`` of a command is zero except ``pkt.ts``, which carries ``cmd.ts`` so that the engine
reads the command's time where it reads a packet's. ``cmd`` of a packet is zero, as are ``ho`` and
``may_insert``, which mly_embr fills in.

Hash
----

H1 and H2 are the same function under two 128-bit keys, ``h1_key`` and ``h2_key``. It is a
parallel keyed construction built from the Chaskey permutation round on four 32-bit words. We chose
a wide, shallow form over a sequential MAC such as SipHash because the whole key is available at
once and the latency counts against the end-to-end budget. Each stage does one layer of 32-bit
additions, which fits the 360 MHz period.

Notation: all words are 32 bits, ``+`` is addition modulo 2^32, ``<<<`` rotates left, and word 0 of
a vector holds its bits 31:0.

1. The 309-bit key, packed as ``flow_key_t``, is read as ten words ``w[0..9]``, with the upper 11
   bits of ``w[9]`` zero. ``w[10]`` and ``w[11]`` are zero.
2. The 128-bit hash key is read as ``k[0..3]``.
3. Three lanes ``j = 0, 1, 2`` start from ``v[i] = w[4j+i] ^ k[(i+j) mod 4] ^ S[i]``, and lane ``j``
   also XORs ``L[j]`` into ``v[0]``. ``S`` is 0x61707865, 0x3320646e, 0x79622d32, 0x6b206574, and
   ``L`` is 0x243f6a88, 0x85a308d3, 0x13198a2e.
4. Each lane runs three rounds.
5. The lane states are XORed together, and then with ``k[0..3]`` word by word.
6. Two more rounds follow, and the hash is ``v[0] ^ v[1] ^ v[2] ^ v[3]``.

One round, split into the two halves that are registered separately:

.. code-block:: none

   first half:  v0 += v1; v1 = (v1 <<< 5) ^ v0; v0 = v0 <<< 16;
                v2 += v3; v3 = (v3 <<< 8) ^ v2;
   second half: v0 += v3; v3 = (v3 <<< 13) ^ v0;
                v2 += v1; v1 = (v1 <<< 7) ^ v2; v2 = v2 <<< 16;

Each lane uses its own rotation of the key words, so two lanes cannot be made to cancel by moving
the same block between them without knowing the key. The construction is not a published PRF and
has far fewer rounds than Chaskey itself, so it is meant to spread flows an attacker cannot aim,
not to authenticate anything. Reset loads the fixed constants of *Hash keys* in the interface
specification, which anyone can read, so software must write random keys before it enables the
datapath. A key must change only while the
datapath is disabled, because descriptors already in the pipeline would mix the old and the new
key.

The testbench and the reference model predict H1 and H2 with the C function in
``dv/model/mly_hash.c``:

.. code-block:: c

   void mly_hash(const svBitVecVal *key, const svBitVecVal *k1, const svBitVecVal *k2,
                 int *h1, int *h2);

imported as ``import "DPI-C" function void mly_hash(input bit [308:0] key, input bit [127:0] k1,
input bit [127:0] k2, output int h1, output int h2)``. ``key`` is the packed ``flow_key_t`` in ten
words, word 0 holding bits 31:0 (``vid`` and ``proto`` are in word 0, ``ipv6`` is bit 20 of word
9). ``k1`` and ``k2`` are ``h1_key`` and ``h2_key`` in four words each, word 0 holding bits 31:0.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - latency
     - 12 cycles from a parser input transfer to ``o_kdesc_valid``, 11 from a command transfer,
       with the output ready
   * - throughput
     - one descriptor per cycle
   * - command service
     - at least one entry in four while a command waits

A logic-only mapping of the unit (Yosys and ABC on the ASAP7 RVT slow-corner cells, no wires) gave
0.99 ns for its longest combinational path, against the 2.78 ns period.

Verification
------------

The testbench (``dv/unit/key``) drives both parser inputs and the command input with random
descriptors and random back-pressure. The expected output of every transfer is computed when the
transfer happens, from a canonical key written in the testbench and from the C hash, and each input
has its own queue, so order per input is checked. The merge decisions are checked where a
descriptor enters the pipeline, which the testbench sees as the pop of an input queue, against the
descriptors it knows to be waiting there: the older head goes first, both directions alternate on
equal stamps, and a waiting command is passed over at most three times. It also checks that no
ready is asserted during reset and that a descriptor offered in the first cycle after reset is
taken. The symmetry run sends
every flow on one input and its reverse on the other and compares key, hashes and direction. Each run
has a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - run
     - content
   * - ``+test=random +seed=1``
     - 4,000 descriptors per input, 1,000 commands, output ready 70 %
   * - ``+test=random +seed=2 +ready=30 +valid=95 +cmd=50``
     - heavy back-pressure, commands often waiting
   * - ``+test=random +seed=3 +ready=100 +valid=100 +cmd=100``
     - all inputs always valid, checks the one-in-four command rule at full rate
   * - ``+test=symmetry +seed=4``
     - 3,000 flows in both directions
   * - ``+test=random +seed=5 +resets=300``
     - reset in mid-traffic about every 300 cycles
