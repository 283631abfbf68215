import os
import subprocess

import pyuvm
from scapy.layers.inet import IP, TCP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.utils import wrpcap

from tb import regs
from tb.env import NdpTest, TestFailure
from tb.traffic import Connection, mac_of, pad

COUNTER_RST = 59
TSHARK_FIELDS = ["tcp.flags.reset", "tcp.flags.ack", "tcp.seq_raw", "tcp.ack_raw", "tcp.srcport",
                 "tcp.dstport", "tcp.window_size_value", "tcp.len", "ip.checksum.status",
                 "tcp.checksum.status"]


def expected_rst(connection, toward, seq, ack):
    """The RST that the specification gives for the end `toward`, built by scapy."""
    source = 1 - toward
    packet = Ether(src=mac_of(connection.ingress[source]), dst=mac_of(connection.ingress[toward]))
    if connection.vlan is not None:
        packet = packet / Dot1Q(vlan=connection.vlan)
    if connection.v6:
        packet = packet / IPv6(src=connection.addr[source], dst=connection.addr[toward], hlim=64)
    else:
        packet = packet / IP(src=connection.addr[source], dst=connection.addr[toward], ttl=64, id=0,
                             flags="DF")
    packet = packet / TCP(sport=connection.tcp_port[source], dport=connection.tcp_port[toward],
                          seq=seq, ack=ack, flags="RA", window=0)
    return pad(bytes(packet))


def tshark_rows(frames_out, path):
    wrpcap(path, [Ether(frame) for frame in frames_out])
    command = ["tshark", "-r", path, "-o", "tcp.check_checksum:TRUE", "-o",
               "ip.check_checksum:TRUE", "-T", "fields", "-E", "separator=|"]
    for name in TSHARK_FIELDS:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    return [dict(zip(TSHARK_FIELDS, line.split("|"))) for line in result.stdout.splitlines() if line]


class RstBasicTest(NdpTest):
    """Handshake and data both ways, then a reset rule hit by the client's segment."""

    v6 = False
    vlan = None
    addresses = ("10.20.0.1", "10.20.0.2")

    async def body(self):
        connection = Connection(*self.addresses, 42000, 8080, v6=self.v6, vlan=self.vlan)
        traffic = connection.handshake()
        traffic += [(connection.data(0, b"hello"), 0), (connection.ack(1), 1)]
        traffic += [(connection.data(1, b"welcome"), 1), (connection.ack(0), 0)]
        await self.send(traffic)

        # both directions forwarded before the reset, so both ends are valid
        await self.drain()
        client_end, server_end = connection.seq
        await self.send([(connection.data(0, b"then KILL\x00 now"), 0)])
        self.expected = [
            (expected_rst(connection, 1, client_end, server_end), connection.port_of(1)),
            (expected_rst(connection, 0, server_end, client_end), connection.port_of(0)),
        ]
        self.ends = (client_end, server_end)
        self.connection = connection

    async def check(self):
        await super().check()
        scoreboard = self.env.scoreboard
        observed = [(frame, tdest, tuser) for frame, tdest, tuser, cycle in scoreboard.egress_frames]
        rsts = [entry for entry in observed if entry[0] in [frame for frame, port in self.expected]]
        if len(rsts) != 2:
            raise TestFailure(f"{len(rsts)} of the two expected RSTs left, "
                              f"{len(scoreboard.rst_frames)} RST frames seen")
        for (frame, port), (seen, tdest, tuser) in zip(self.expected, rsts):
            if seen != frame:
                raise TestFailure("RSTs out of order: the receiver's must leave first")
            if tdest != 0 or tuser != port << 5:
                raise TestFailure(f"RST tdest/tuser {tdest}/{tuser:#x}, expected 0/{port << 5:#x}")
        first = observed.index(rsts[0])
        if observed[first + 1] != rsts[1]:
            raise TestFailure("the two RSTs did not leave back to back")

        rows = tshark_rows([frame for frame, port in self.expected],
                           os.path.join(os.getcwd(), f"{type(self).__name__}-rst.pcap"))
        client_end, server_end = self.ends
        wanted = [(client_end, server_end, self.connection.tcp_port[0], self.connection.tcp_port[1]),
                  (server_end, client_end, self.connection.tcp_port[1], self.connection.tcp_port[0])]
        for row, (seq, ack, sport, dport) in zip(rows, wanted):
            if (row["tcp.flags.reset"] not in ("1", "True") or row["tcp.flags.ack"] not in ("1", "True")
                    or int(row["tcp.seq_raw"]) != seq or int(row["tcp.ack_raw"]) != ack
                    or int(row["tcp.srcport"]) != sport or int(row["tcp.dstport"]) != dport
                    or int(row["tcp.window_size_value"]) != 0 or int(row["tcp.len"]) != 0):
                raise TestFailure(f"tshark decodes the RST as {row}")
            if row["tcp.checksum.status"] != "1" or row["ip.checksum.status"] not in ("1", ""):
                raise TestFailure(f"tshark finds a bad checksum: {row}")

        await self.bench.write(regs.CMD, regs.CMD_SNAPSHOT)
        sent = await self.bench.read(regs.COUNTER + 8 * COUNTER_RST)
        if sent != 2:
            raise TestFailure(f"RST counter {sent}, expected 2")


@pyuvm.test()
class RstIpv4Test(RstBasicTest):
    pass


@pyuvm.test()
class RstIpv6VlanTest(RstBasicTest):
    v6 = True
    vlan = 100
    addresses = ("2001:db8::20:1", "2001:db8::20:2")
