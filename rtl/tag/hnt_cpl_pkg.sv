// Bank geometry and ranking shared by the completion log's drain and bank rule.
package hnt_cpl_pkg;

  localparam int unsigned CplBanks = 8;
  localparam int unsigned CplBankW = $clog2(CplBanks);
  localparam int unsigned CplBankAw = 6;  // lines per bank, as an address width
  localparam int unsigned CplRankW = CplBankW + 1;

  // BANK RANKING
  // Rank 0 is the fullest available bank. Equal counts are ordered by the
  // busy flag, a bank that is not busy first, and then by the order number.
  // Each bank is ranked only against the available ones.
  function automatic logic [CplBanks-1:0][CplRankW-1:0] rank_banks(
      logic [CplBanks-1:0][CplBankAw:0] counts, logic [CplBanks-1:0] avail,
      logic [CplBanks-1:0] busy, logic [CplBanks-1:0][CplBankW-1:0] order);
    logic [CplBanks-1:0][CplRankW-1:0] rank;
    for (int b = 0; b < CplBanks; b++) begin
      rank[b] = '0;
      for (int c = 0; c < CplBanks; c++) begin
        if (c != b && avail[c]) begin
          if (counts[c] > counts[b] || (counts[c] == counts[b] && (busy[c] != busy[b] ?
              busy[b] : order[c] < order[b]))) begin
            rank[b] = rank[b] + 1'b1;
          end
        end
      end
    end
    return rank;
  endfunction

endpackage
