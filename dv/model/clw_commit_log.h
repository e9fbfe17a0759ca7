#ifndef CLW_COMMIT_LOG_H
#define CLW_COMMIT_LOG_H

#include <istream>
#include <string>
#include <vector>

#include "clw_model.h"

// Reads Spike -l --log-commits output into commit records. Exception and
// interrupt lines set trap and trap_epc on the record before them.
bool clw_read_commit_log(std::istream& in, std::vector<ClwCommit>& records, std::string& error);
bool clw_read_commit_log_file(const std::string& path, std::vector<ClwCommit>& records, std::string& error);

#endif
