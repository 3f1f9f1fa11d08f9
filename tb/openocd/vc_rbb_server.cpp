// OpenOCD remote_bitbang server for the peer bench, called through DPI-C: one
// client on 127.0.0.1, blocking reads, replies held until the next read.
#include <arpa/inet.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <unistd.h>

#include <cerrno>
#include <cstdio>
#include <cstring>
#include <string>

namespace {

int listen_fd = -1;
int client_fd = -1;
unsigned char in_buf[4096];
size_t in_len = 0;
size_t in_pos = 0;
unsigned char out_buf[4096];
size_t out_len = 0;
int idle_timeout_ms = 60000;

bool flush_out() {
  size_t sent = 0;
  while (sent < out_len) {
    ssize_t count = send(client_fd, out_buf + sent, out_len - sent, MSG_NOSIGNAL);
    if (count < 0 && errno == EINTR) continue;
    if (count <= 0) return false;
    sent += static_cast<size_t>(count);
  }
  out_len = 0;
  return true;
}

}  // namespace

// Listens on an ephemeral loopback port, publishes the port number in
// port_file (written whole, then renamed) and waits for one client.
extern "C" int vc_rbb_open(const char* port_file, int accept_timeout_ms, int read_timeout_ms) {
  idle_timeout_ms = read_timeout_ms;
  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  int one = 1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  sockaddr_in addr{};
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  if (bind(listen_fd, reinterpret_cast<sockaddr*>(&addr), sizeof(addr)) != 0) return -2;
  if (listen(listen_fd, 1) != 0) return -3;
  socklen_t addr_len = sizeof(addr);
  if (getsockname(listen_fd, reinterpret_cast<sockaddr*>(&addr), &addr_len) != 0) return -4;
  const std::string tmp_name = std::string(port_file) + ".tmp";
  FILE* file = std::fopen(tmp_name.c_str(), "w");
  if (file == nullptr) return -5;
  std::fprintf(file, "%d\n", ntohs(addr.sin_port));
  std::fclose(file);
  if (std::rename(tmp_name.c_str(), port_file) != 0) return -6;
  pollfd waiting{listen_fd, POLLIN, 0};
  if (poll(&waiting, 1, accept_timeout_ms) <= 0) return -7;
  client_fd = accept(listen_fd, nullptr, nullptr);
  close(listen_fd);
  listen_fd = -1;
  if (client_fd < 0) return -8;
  setsockopt(client_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
  return 0;
}

// Next command byte; -1 when the client closed, failed or went silent.
extern "C" int vc_rbb_getc() {
  if (in_pos == in_len) {
    if (!flush_out()) return -1;
    pollfd waiting{client_fd, POLLIN, 0};
    if (poll(&waiting, 1, idle_timeout_ms) <= 0) return -1;
    ssize_t count;
    do {
      count = recv(client_fd, in_buf, sizeof(in_buf), 0);
    } while (count < 0 && errno == EINTR);
    if (count <= 0) return -1;
    in_len = static_cast<size_t>(count);
    in_pos = 0;
  }
  return in_buf[in_pos++];
}

extern "C" int vc_rbb_putc(int value) {
  if (out_len == sizeof(out_buf) && !flush_out()) return -1;
  out_buf[out_len++] = static_cast<unsigned char>(value);
  return 0;
}

extern "C" void vc_rbb_close() {
  if (client_fd >= 0) {
    flush_out();
    close(client_fd);
    client_fd = -1;
  }
  if (listen_fd >= 0) {
    close(listen_fd);
    listen_fd = -1;
  }
}
