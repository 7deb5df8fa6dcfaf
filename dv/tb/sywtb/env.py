import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from sywmodel import REGS, Router, TableProtection, TimeCodeUnit, TunnelConfig
from sywmodel.ecc import COUNTER_NAMES, SWEEP_CYCLES
from sywmodel.lnode import ProtocolMap
from sywmodel.routing import EEP, EOP

from .links import CLOCK_PS, LinkBank
from .mac import MacReceiveModel, MacTransmitModel

STREAMS = 4


def counter_names():
    names = {}
    for name in REGS.names():
        value = getattr(REGS, name)
        if name.startswith("GCNT_") and name != "GCNT_COUNT" and isinstance(value, int):
            names[value] = name[5:]
    for number, name in COUNTER_NAMES.items():
        names.setdefault(number, name)
    missing = sorted(set(range(REGS.GCNT_COUNT)) - set(names))
    if missing:
        raise ValueError(f"global counters {missing} have no name")
    return names


def n_links_of(dut):
    return int(os.environ.get("SYW_N_LINKS", "24"))


class Testbench:
    """The block with its codecs, local node, MAC and APB host around it.

    Every register address comes from the register header. The model objects
    (`router`, `tcode`, `pid_map`, `tunnel`) follow what the test writes."""

    def __init__(self, dut, seed=1, rate=400.0):
        self.dut = dut
        self.n = n_links_of(dut)
        self.local_port = self.n + 1
        self.tunnel_port = self.n + 2
        self.ports = self.n + 2
        self.random = random.Random(seed)
        self.log = dut._log
        self.links = LinkBank(dut, self.n, rate, seed)
        dut.rst_n.value = 0
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=200)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.apb._run_coroutine_obj.cancel()
        self.apb._run_coroutine_obj = None
        self.apb_lock = Lock()
        self.ln_tx = []
        self.ln_rx = []
        for s in range(STREAMS):
            source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"s_ln{s}_axis"), dut.clk)
            sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"m_ln{s}_axis"), dut.clk)
            source.log.setLevel("WARNING")
            sink.log.setLevel("WARNING")
            self.ln_tx.append(source)
            self.ln_rx.append(sink)
        self.mac_tx = MacTransmitModel(dut, dut.clk)
        self.mac_tx.monitor.log.setLevel("WARNING")
        self.mac_rx = MacReceiveModel(dut, dut.clk)
        self.mac_rx.source.log.setLevel("WARNING")
        self.protection = TableProtection(self.n)
        self.router = Router(self.n, protection=self.protection)
        self.tcode = TimeCodeUnit(self.n)
        self.pid_map = ProtocolMap()
        self.tunnel = TunnelConfig()
        self.ctrl = 0
        self.resets = 0

    @property
    def cycle(self):
        return self.links.cycle

    async def start(self, reset_cycles=8):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self.links.run())
        cocotb.start_soon(self.mac_tx.run())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8, wait_tables=True):
        """Assert rst_n for `cycles` and release it after a rising edge, then
        wait for the initialization sweep unless `wait_tables` is false.

        The codecs, node and MAC are not reset. The model state that the
        block resets returns to its reset values."""
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.protection.reset()
        self.router = Router(self.n, protection=self.protection)
        self.tcode = TimeCodeUnit(self.n)
        self.pid_map = ProtocolMap()
        self.tunnel = TunnelConfig()
        self.ctrl = 0
        self.dut.rst_n.value = 1
        self.resets += 1
        cocotb.start_soon(self._sweep())
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        if wait_tables:
            await self.tables_ready()

    async def tables_ready(self, limit=2 * SWEEP_CYCLES):
        """Polls STATUS until the initialization sweep has finished. Table
        window accesses wait for it, longer than the APB host's timeout."""
        start = self.cycle
        while not await self.read(REGS.STATUS) & REGS.STATUS_TABLES_READY:
            if self.cycle - start > limit:
                raise AssertionError(f"TABLES_READY not set {limit} cycles after reset")

    async def _sweep(self):
        resets = self.resets
        await ClockCycles(self.dut.clk, SWEEP_CYCLES)
        if resets == self.resets:
            self.protection.sweep()

    async def clocks(self, n):
        await ClockCycles(self.dut.clk, n)

    # APB
    async def _apb(self, access):
        """The host's loop wakes every cycle while it exists, so it runs only
        around an access and is stopped once the bus is idle again.

        Accesses from several coroutines take turns, because stopping the
        loop after one access would cut another one short in its access phase."""
        async with self.apb_lock:
            if self.apb._run_coroutine_obj is None or self.apb._run_coroutine_obj.done():
                self.apb._restart()
            result = await access
            await RisingEdge(self.dut.clk)
            await RisingEdge(self.dut.clk)
            if self.apb.empty_tx:
                self.apb._run_coroutine_obj.cancel()
                self.apb._run_coroutine_obj = None
        return result

    async def write(self, address, value):
        await self._apb(self.apb.write(address, value & 0xFFFFFFFF))

    async def read(self, address):
        return await self._apb(self.apb.read(address))

    async def write_error(self, address, value=0):
        await self._apb(self.apb.write(address, value, error_expected=True))

    async def read_error(self, address):
        return await self._apb(self.apb.read(address, error_expected=True))

    async def set_ctrl(self, sched=None, master=None, share_prio=None, tunnel=None, tc_flags=None):
        fields = [
            (sched, REGS.CTRL_SCHED_EN),
            (master, REGS.CTRL_MASTER),
            (share_prio, REGS.CTRL_SHARE_PRIO),
            (tunnel, REGS.CTRL_TUNNEL_EN),
        ]
        for value, bit in fields:
            if value is not None:
                self.ctrl = self.ctrl | bit if value else self.ctrl & ~bit
        if tc_flags is not None:
            shift = REGS.CTRL_TC_FLAGS_SHIFT
            self.ctrl = self.ctrl & ~(3 << shift) | (tc_flags & 3) << shift
        await self.write(REGS.CTRL, self.ctrl)
        self.tcode.master = bool(self.ctrl & REGS.CTRL_MASTER)
        self.tcode.tunnel_on = bool(self.ctrl & REGS.CTRL_TUNNEL_EN)

    async def set_route(self, address, ports, delete=False, distribution=False, valid=True):
        mask = 0
        for p in ports:
            mask |= 1 << (p - 1)
        word = mask | delete << 28 | distribution << 29 | valid << 31
        await self.write(REGS.ROUTE(address), word)
        self.router.set_entry(address, mask, delete, distribution, valid)
        self.protection.route_write(address)

    async def inject(self, value):
        await self.write(REGS.ECC_INJECT, value)
        self.protection.write_inject(value)

    async def set_allowed(self, port, ports):
        mask = 0
        for p in ports:
            mask |= 1 << (p - 1)
        await self.write(REGS.PORT_ALLOWED(port), mask)
        self.router.allowed[port] = mask

    async def set_hol(self, port, units):
        await self.write(REGS.PORT_HOL(port), units)

    async def set_pid(self, identifier, stream, valid=True):
        await self.write(REGS.PIDMAP(identifier), stream & 3 | valid << 2)
        self.pid_map.set(identifier, stream, valid)

    async def port_ctrl(self, port, guard=False, fail_open=False, tc_rx=True, tc_tx=True):
        value = (
            guard * REGS.PORT_CTRL_GUARD_EN
            | fail_open * REGS.PORT_CTRL_FAIL_OPEN
            | tc_rx * REGS.PORT_CTRL_TC_RX_EN
            | tc_tx * REGS.PORT_CTRL_TC_TX_EN
        )
        await self.write(REGS.PORT_CTRL(port), value)
        self.tcode.rx_enable[port] = tc_rx
        self.tcode.tx_enable[port] = tc_tx

    # counters
    async def global_counter(self, name):
        numbers = {v: k for k, v in counter_names().items()}
        return await self.read(REGS.GCNT(numbers[name]))

    async def global_counters(self):
        """Every global counter by name. The per-copy and per-bank table error
        counters are function-like macros, so they are named from the model
        with the copy or bank as a suffix."""
        names = counter_names()
        return {name: await self.read(REGS.GCNT(number)) for number, name in sorted(names.items())}

    async def port_counters(self, port):
        return {
            "SPILL": await self.read(REGS.PCNT_SPILL(port)),
            "EEP": await self.read(REGS.PCNT_EEP(port)),
            "GUARD": await self.read(REGS.PCNT_GUARD(port)),
            "DRAIN": await self.read(REGS.PCNT_DRAIN(port)),
        }

    async def clear_counters(self):
        for n in range(REGS.GCNT_COUNT):
            await self.write(REGS.GCNT(n), 0)
        for p in range(1, self.ports + 1):
            for address in (REGS.PCNT_SPILL(p), REGS.PCNT_EEP(p), REGS.PCNT_GUARD(p),
                            REGS.PCNT_DRAIN(p)):
                await self.write(address, 0)

    # local node
    async def ln_send(self, stream, data, eep=False):
        data = bytes(data)
        user = [0] * (len(data) - 1) + [1 if eep else 0]
        await self.ln_tx[stream].send(AxiStreamFrame(data, tuser=user))

    def ln_received(self, stream):
        """Packets delivered on a receive stream as (bytes, end marker)."""
        packets = []
        sink = self.ln_rx[stream]
        while not sink.empty():
            frame = sink.recv_nowait(compact=False)
            data = bytes(b for b, k in zip(frame.tdata, frame.tkeep) if k)
            user = frame.tuser[-1] if frame.tuser else 0
            packets.append((data, EEP if user else EOP, frame))
        return packets

    async def idle(self, timeout=200000, quiet=200):
        """Wait until every source is empty and nothing has moved for `quiet`
        cycles. Fails after `timeout` cycles."""
        start = self.cycle
        last = None
        still = 0
        while self.cycle - start < timeout:
            await ClockCycles(self.dut.clk, 8)
            busy = (
                not self.links.idle()
                or any(not s.idle() for s in self.ln_tx)
                or not self.mac_rx.source.idle()
            )
            moved = (
                sum(len(s.packets) for s in self.links.sinks),
                sum(len(s.chars) for s in (k.current for k in self.links.sinks) if s),
                self.mac_tx.beats,
                sum(s.queue_occupancy_bytes for s in self.ln_rx),
            )
            if busy or moved != last:
                still = 0
                last = moved
            else:
                still += 8
                if still >= quiet:
                    return self.cycle
        for source in self.links.sources:
            self.log.error(
                f"link {source.link}: {len(source.queue)} queued, packet at {source.index}"
                f" of {len(source.packet.chars) if source.packet else 0}, valid {source.valid}"
            )
        for sink in self.links.sinks:
            self.log.error(f"output {sink.link}: {len(sink.packets)} packets")
        raise AssertionError(f"traffic did not settle within {timeout} cycles")

    async def flush_links(self):
        """Send a lone end marker on every running link. The block drops
        received characters up to the first end marker after a reset, and
        drops an empty packet anyway, so this is lost either way."""
        for link in range(1, self.n + 1):
            if self.links.running >> (link - 1) & 1:
                self.links.send(link, [EOP])
        await self.clocks(20)

    async def expect_counters(self, expected, names=None):
        """Reads the global counters and returns mismatches with `expected`
        (a dict by counter name; missing names must read zero)."""
        counters = await self.global_counters()
        errors = []
        for name, value in counters.items():
            if names is not None and name not in names:
                continue
            want = expected.get(name, 0)
            if value != want:
                errors.append(f"counter {name}: {value}, expected {want}")
        return errors, counters
